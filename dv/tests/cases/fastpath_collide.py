"""Two ingresses of one speed ask for one idle egress, their decisions swept across each other."""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, new_case, source, station
from common import unicast_entries
from model import packets
from model import timebase as tb

# Per speed: two ingresses from different lookup pairs and the egress they share
GROUPS = {SPEED_10G: (0, 2, 1), SPEED_25G: (4, 6, 5)}
PORTS_10G = (0, 1, 2, 3)
# A receive phase that puts the two 25G decisions on every cycle around each other. The 10G
# ingresses share a phase, so their first valids can meet.
RX_PHASES = {6: 1}
OFFSETS = range(-8, 9)
REPEATS = 2
SLOT_CYCLES = 500


def decision_cycle(sof, speed, phase):
    """Three cycles after the first receive valid after /S/ at 10G, after the third at 25G."""
    count = 1 if speed == SPEED_10G else 3
    cycle = sof
    while count:
        cycle += 1
        count -= tb.pattern_valid(cycle, speed, phase)
    return cycle + 3


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in PORTS_10G}
    stimulus, rng = new_case("fastpath_collide", ports, seed, speeds)
    for port, phase in RX_PHASES.items():
        stimulus.set_speed(port, stimulus.pcs[port]["speed"], rx_phase=phase)
    configure(stimulus)
    unicast_entries(stimulus, [egress for _, _, egress in GROUPS.values()])
    stimulus.go()

    tag = 0
    cycle = 40
    pairs = []
    for speed, (first, second, egress) in GROUPS.items():
        for offset in OFFSETS:
            for _ in range(REPEATS):
                sof = cycle + rng.randrange(tb.PATTERN_PERIOD)
                idents = []
                for port, at in ((first, sof), (second, sof + offset)):
                    data = packets.test_frame(station(egress), source(port), rng.choice((64, 65)),
                                              tag)
                    idents.append(stimulus.frame(port, at, data, lane=rng.choice((0, 8))))
                    tag += 1
                pairs.append(idents)
                cycle += SLOT_CYCLES
    stimulus.notes["pairs"] = pairs
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 2000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The earlier decision takes the fast path, and neither does when the two meet."""
    departures = {copy.frame_id: (copy, frame) for copy, frame in matcher.matched}
    pcs = {int(port): values for port, values in scenario["pcs"].items()}
    outcomes = {}
    for idents in scenario["notes"]["pairs"]:
        if any(ident not in departures for ident in idents):
            tally.check("collide", False, f"frames {idents} not both delivered")
            continue
        decided = []
        fast = []
        for ident in idents:
            copy, frame = departures[ident]
            speed = copy.ingress_speed
            decided.append(decision_cycle(copy.sof_cycle, speed,
                                          pcs[copy.ingress]["rx_phase"]))
            launch = tb.first_strobe(copy.sof_cycle + tb.L_LAUNCH[speed], copy.egress_speed,
                                     pcs[copy.egress]["tx_phase"])
            fast.append(frame.cycle == launch and frame.lane == 8)
        owed = [decided[0] < decided[1], decided[1] < decided[0]]
        outcomes.setdefault((speed, decided[1] - decided[0]), set()).add(tuple(fast))
        tally.check("collide", fast == owed, f"frames {idents} decided at {decided}: fast path "
                    f"{fast}, owed {owed}")
    for (speed, distance), seen in sorted(outcomes.items()):
        print(f"{'25G' if speed == SPEED_25G else '10G'} second decision {distance:+d}: fast "
              f"path taken {sorted(seen)}")
