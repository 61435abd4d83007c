"""Runts and early-ended frames that end before their decision, each followed closely by a frame
to another egress.

A 25G cut-through ingress sends a frame with a good FCS that ends before its forwarding decision
(runts of 31 to 51 bytes in both lanes, and 64-byte frames with a control character at byte 42)
to the station behind port 1, and right behind it a 134-byte frame to the station behind port 0.
Each frame gets its own decision, so the follower leaves port 0 only and never port 1. The runt
is counted and dropped, or stomped if its fast-path grant came before its verdict.
"""

from common import COUNTERS, early_verdict_ingress, new_case, source, station
from model import packets
from model import timebase as tb

INGRESS = 2
RUNT_EGRESS = 1
FOLLOW_EGRESS = 0
MTU = 200
RUNT_LENGTHS = range(31, 52)
LANES = (0, 8)
FOLLOWER = 134
# The control character that ends a 64-byte frame early, as a byte index
EARLY_END = 42
# Follower placement: the first start the gap rule allows, or lane 0 five cycles after the
# runt's SOF
FOLLOWS = ("next", "lane0")
PERIOD = 160


def build(seed):
    stimulus, rng = new_case("runt_next_decision", 4, seed)
    early_verdict_ingress(stimulus, rng, INGRESS, MTU, (FOLLOW_EGRESS, RUNT_EGRESS))

    trials = [("runt", length, lane, follow) for length in RUNT_LENGTHS for lane in LANES
              for follow in FOLLOWS]
    trials += [("control", 64, lane, follow) for lane in LANES for follow in FOLLOWS]
    rng.shuffle(trials)
    tag = 0
    cycle = 100
    pairs = []
    for kind, length, lane, follow in trials:
        start = cycle + rng.randrange(tb.PATTERN_PERIOD)
        data = packets.test_frame(station(RUNT_EGRESS), source(INGRESS), 64, tag)[:length - 4]
        code_error = EARLY_END if kind == "control" else -1
        first = stimulus.frame(INGRESS, start, data, lane=lane, code_error=code_error)
        tag += 1
        data = packets.test_frame(station(FOLLOW_EGRESS), source(INGRESS), FOLLOWER, tag)
        if follow == "next":
            second = stimulus.frame(INGRESS, start + 1, data, lane=-1)
        else:
            second = stimulus.frame(INGRESS, start + 5, data, lane=0)
        tag += 1
        pairs.append((first, second, kind, length, lane, follow))
        cycle += PERIOD
    stimulus.notes["pairs"] = pairs
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_admission",),
                           cycle=cycle + 500)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each follower left port 0 once and no other port, and no copy of it left port 1."""
    departures = {}
    for frame in log.tx:
        departures.setdefault(bytes(frame.data[:-4]), []).append(frame)
    for first, second, kind, length, lane, follow in scenario["notes"]["pairs"]:
        body = bytes.fromhex(expected.frames[second]["data"])[:-4]
        seen = [(frame.port, frame.cycle) for frame in departures.get(body, [])]
        _, sof, _ = log.rx.get(first, (None, None, None))
        end = log.rx_end.get(first)
        _, follower_sof, follower_lane = log.rx.get(second, (None, None, None))
        tally.check("own-decision", seen and all(port == FOLLOW_EGRESS for port, _ in seen),
                    f"{kind} of {length} bytes in lane {lane} (frame {first}, /S/ {sof}, /T/ "
                    f"{end}) to port {RUNT_EGRESS}, then {FOLLOWER}-byte frame {second} to port "
                    f"{FOLLOW_EGRESS} (/S/ {follower_sof} lane {follower_lane}): it left at "
                    f"(port, cycle) {seen}")
