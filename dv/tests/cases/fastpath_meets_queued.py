"""A fast-path frame to an idle egress for which another ingress holds a stored copy."""

from common import COUNTERS, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets
from model import timebase as tb

# Per speed: the store-and-forward ingress, whose copy may only be granted once whole, the
# cut-through ingress and the egress
GROUPS = {tb.SPEED_25G: (1, 2, 3), tb.SPEED_10G: (4, 6, 5)}
PORTS_10G = (4, 5, 6)
STORED_SIZE = 1518
OFFSETS = range(-64, 65, 4)
# The stored copy's grant stands from the fourth cycle after it became eligible, which comes a
# few cycles after its last byte at the pins. Within this many cycles of that byte either frame
# may go first.
FREE_WINDOW = 24
SLOT_CYCLES = 900


def decision_cycle(sof, speed, phase):
    """Three cycles after the first receive valid after /S/ at 10G, after the third at 25G."""
    cycle = sof
    count = 1 if speed == tb.SPEED_10G else 3
    while count:
        cycle += 1
        count -= tb.pattern_valid(cycle, speed, phase)
    return cycle + 3


def build(seed, ports=8):
    speeds = {port: tb.SPEED_10G for port in PORTS_10G}
    stimulus, rng = new_case("fastpath_meets_queued", ports, seed, speeds)
    configure(stimulus, per_port={stored: {"cut": 0} for stored, _, _ in GROUPS.values()})
    unicast_entries(stimulus, [egress for _, _, egress in GROUPS.values()])
    stimulus.go()

    tag = 0
    cycle = 40
    pairs = []
    for speed, (stored_ingress, fast_ingress, egress) in GROUPS.items():
        for offset in OFFSETS:
            data = packets.test_frame(station(egress), source(stored_ingress), STORED_SIZE, tag)
            stored = stimulus.frame(stored_ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            end = cycle + frame_cycles(STORED_SIZE, speed)
            data = packets.test_frame(station(egress), source(fast_ingress), 64, tag)
            fast = stimulus.frame(fast_ingress, end + offset - 8, data, lane=rng.choice((0, 8)))
            tag += 1
            pairs.append((stored, fast))
            cycle += SLOT_CYCLES + frame_cycles(STORED_SIZE, speed) \
                + rng.randrange(tb.PATTERN_PERIOD)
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
        speed = copy.ingress_speed
        decided = decision_cycle(copy.sof_cycle, speed, pcs[copy.ingress]["rx_phase"])
        launch = tb.first_strobe(copy.sof_cycle + tb.L_LAUNCH[speed], speed,
                                 pcs[copy.egress]["tx_phase"])
        went_fast = frame.cycle == launch and frame.lane == 8
        stored_first = departures[stored][1].cycle < frame.cycle
        distance = decided - log.rx_end[stored]
        seen.setdefault(speed, {})[distance] = went_fast
        if abs(distance) <= FREE_WINDOW:
            continue
        owed = distance < 0
        tally.check("meets-queued", went_fast == owed and stored_first != owed,
                    f"frame {fast} decided {distance:+d} cycles from the end of stored frame "
                    f"{stored}: fast path {went_fast}, stored copy first {stored_first}, fast "
                    f"path owed {owed}")
    for speed, outcomes in sorted(seen.items()):
        fast_at = sorted(distance for distance, went in outcomes.items() if went)
        queued_at = sorted(distance for distance, went in outcomes.items() if not went)
        print(f"{'25G' if speed == tb.SPEED_25G else '10G'} decision minus the stored frame's "
              f"end: fast at {fast_at}, queued at {queued_at}")
