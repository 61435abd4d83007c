"""A fast-path frame to an idle egress for which another ingress holds a stored copy."""

from common import COUNTERS, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets
from model import timebase as tb

# The stored copy comes from a store-and-forward ingress, so it may only be granted once whole
STORED_INGRESS = 1
FAST_INGRESS = 2
EGRESS = 3
STORED_SIZE = 1518
OFFSETS = range(-64, 65, 4)
# The stored copy's grant stands from the fourth cycle after it became eligible, which comes a
# few cycles after its last byte at the pins. Within this many cycles of that byte either frame
# may go first.
FREE_WINDOW = 24
SLOT_CYCLES = 900


def decision_cycle(sof, phase):
    """Three cycles after the third receive valid after /S/, at 25G."""
    cycle = sof
    count = 3
    while count:
        cycle += 1
        count -= tb.pattern_valid(cycle, tb.SPEED_25G, phase)
    return cycle + 3


def build(seed, ports=8):
    stimulus, rng = new_case("fastpath_meets_queued", ports, seed)
    configure(stimulus, per_port={STORED_INGRESS: {"cut": 0}})
    unicast_entries(stimulus, (EGRESS,))
    stimulus.go()

    tag = 0
    cycle = 40
    pairs = []
    for offset in OFFSETS:
        data = packets.test_frame(station(EGRESS), source(STORED_INGRESS), STORED_SIZE, tag)
        stored = stimulus.frame(STORED_INGRESS, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        end = cycle + frame_cycles(STORED_SIZE, tb.SPEED_25G)
        data = packets.test_frame(station(EGRESS), source(FAST_INGRESS), 64, tag)
        fast = stimulus.frame(FAST_INGRESS, end + offset - 8, data, lane=rng.choice((0, 8)))
        tag += 1
        pairs.append((stored, fast))
        cycle += SLOT_CYCLES + rng.randrange(tb.PATTERN_PERIOD)
    stimulus.notes["pairs"] = pairs
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 2000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Fast path while the stored copy is not yet eligible, queued once its grant stands."""
    departures = {copy.frame_id: (copy, frame) for copy, frame in matcher.matched}
    pcs = {int(port): values for port, values in scenario["pcs"].items()}
    seen = {}
    for stored, fast in scenario["notes"]["pairs"]:
        if stored not in departures or fast not in departures or stored not in log.rx_end:
            tally.check("meets-queued", False, f"frames {stored} and {fast} not both delivered")
            continue
        copy, frame = departures[fast]
        decided = decision_cycle(copy.sof_cycle, pcs[FAST_INGRESS]["rx_phase"])
        launch = tb.first_strobe(copy.sof_cycle + tb.L_LAUNCH[tb.SPEED_25G], tb.SPEED_25G,
                                 pcs[EGRESS]["tx_phase"])
        went_fast = frame.cycle == launch and frame.lane == 8
        stored_first = departures[stored][1].cycle < frame.cycle
        distance = decided - log.rx_end[stored]
        seen[distance] = (went_fast, stored_first)
        if abs(distance) <= FREE_WINDOW:
            continue
        owed = distance < 0
        tally.check("meets-queued", went_fast == owed and stored_first != owed,
                    f"frame {fast} decided {distance:+d} cycles from the end of stored frame "
                    f"{stored}: fast path {went_fast}, stored copy first {stored_first}, fast "
                    f"path owed {owed}")
    fast_at = sorted(distance for distance, (went, _) in seen.items() if went)
    queued_at = sorted(distance for distance, (went, _) in seen.items() if not went)
    print(f"decision minus the stored frame's end: fast at {fast_at}, queued at {queued_at}")
