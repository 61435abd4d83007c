"""Runts whose forwarding decision comes after the next frame of their port has started.

Port 2 at 25G sends a runt of 31 to 51 bytes to the station on port 1, or a 64-byte frame cut by
a code error at byte 42, and right behind it a good 134-byte frame to the station on port 0.
The runt's decision trails its end, so it must still be the runt's: the runt is dropped and
counted once, and the next frame takes the fast path to port 0 alone. Port 3 keeps port 1 busy
with back-to-back frames, so that no copy of a runt could take the fast path. With busy unset
port 1 is idle, and a runt's copy may leave stomped or be dropped, since its verdict comes
before its decision (Receive).
"""

from common import COUNTERS, configure, new_case, source, station
from model import ethernet as eth
from model import packets
from model import timebase as tb

INGRESS = 2
RUNT_EGRESS = 1
NEXT_EGRESS = 0
MTU = 200
RUNT_LENGTHS = range(31, 52, 2)
CODE_LENGTH = 64
CODE_AT = 42
CODE_REPEATS = 2
BLOCKER = 3
# Short enough that a frame being written leaves room for the next one's admission in the 8
# pages of this build, and a step a little less than its time on the wire, so that the frames
# queue back to back
BLOCKER_LENGTH = 640
BLOCKER_MTU = 700
BLOCKER_STEP = 66
NEXT_LENGTH = 134
LANES = (0, 8)
# Cycles from the short frame's /S/ to the cycle from which the next frame may start
GAPS = range(3, 10)
START = 200
ROUND_CYCLES = 300


def build(seed, name="runt_late_decision", busy=True):
    stimulus, rng = new_case(name, 4, seed)
    configure(stimulus, per_port={INGRESS: {"mtu": MTU}, BLOCKER: {"mtu": BLOCKER_MTU}})
    for port in (NEXT_EGRESS, RUNT_EGRESS):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    trials = [(length, lane, -1, gap) for length in RUNT_LENGTHS for lane in LANES
              for gap in GAPS]
    trials += [(CODE_LENGTH, lane, CODE_AT, gap) for lane in LANES for gap in GAPS
               for _ in range(CODE_REPEATS)]
    rng.shuffle(trials)

    tag = 0
    cycle = START
    pairs = []
    for length, lane, code_error, gap in trials:
        body = packets.test_frame(station(RUNT_EGRESS), source(INGRESS), 64, tag)
        short = stimulus.frame(INGRESS, cycle, eth.with_fcs(body[:length - 4]), lane=lane,
                               fcs=False, code_error=code_error, must=busy)
        tag += 1
        # It starts in the first lane 0 or 8 from that cycle that follows the short frame's /T/
        data = packets.test_frame(station(NEXT_EGRESS), source(INGRESS), NEXT_LENGTH, tag)
        follower = stimulus.frame(INGRESS, cycle + gap, data)
        tag += 1
        pairs.append((short, follower))
        cycle += ROUND_CYCLES + rng.randrange(tb.PATTERN_PERIOD)

    # Back-to-back frames that hold port 1 from before the first runt to after the last
    if busy:
        for start in range(START - 200, cycle + 100, BLOCKER_STEP):
            data = packets.test_frame(station(RUNT_EGRESS), source(BLOCKER), BLOCKER_LENGTH, tag)
            stimulus.frame(BLOCKER, start, data)
            tag += 1
    stimulus.notes["pairs"] = pairs
    stimulus.read_counters([INGRESS], COUNTERS, cycle=cycle + 1000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every frame behind a runt left port 0 once and good, and no copy of it left port 1."""
    sent = {}
    for copy, frame in matcher.matched:
        sent.setdefault(copy.frame_id, []).append(frame)
    for short, follower in scenario["notes"]["pairs"]:
        if follower not in log.rx or short not in log.rx:
            tally.check("next-frame", False, f"frames {short} and {follower} not both received")
            continue
        gap = log.rx[follower][1] - log.rx_end.get(short, 0)
        frames = sent.get(follower, [])
        ports = sorted(frame.port for frame in frames)
        tally.check("next-frame", ports == [NEXT_EGRESS] and not frames[0].error,
                    f"frame {follower}, {gap} cycles after the end of {short}, left ports "
                    f"{ports}" + (" stomped" if frames and frames[0].error else ""))
    print(f"short frames followed closely: {len(scenario['notes']['pairs'])}")
