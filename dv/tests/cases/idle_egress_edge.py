"""A frame to an egress whose previous frame is still leaving, its SOF swept across that /T/."""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, new_case, source
from common import station, unicast_entries
from model import packets
from model import timebase as tb

# Per speed: the ingress of the previous frame, the ingress of the new one, and the egress
PAIRS = {SPEED_10G: (0, 1, 2), SPEED_25G: (4, 5, 6)}
PORTS_10G = (0, 1, 2, 3)
OFFSETS = range(-24, 25)
# Receive phases of the new frame's ingresses against the transmit strobes, so the decision
# falls on every cycle around the previous /T/. Ports 0 and 1 share theirs for the second sweep.
RX_PHASES = {0: 2, 1: 2, 5: 7}
# Long enough that the new SOF always follows the previous one by more than five cycles
PREVIOUS_SIZES = (128, 129, 200, 300)
PAIR_CYCLES = 700
# At 10G ports 2k and 2k + 1 share a table copy, and when their first valids after /S/ meet,
# port 2k + 1 decides a cycle later. The second sweep has port 0 start with port 1 (to the idle
# egress 3) or not, with the new frame's decision around the edge.
SHARED = {"first": 3, "second": 1, "partner": 0, "egress": 2, "partner_egress": 3}
SHARED_OFFSETS = range(-10, 3)
TAIL_LANE = 13
IDLE_AFTER = 2


def strobe_count(cycle, count, speed, phase):
    """Cycle of the count-th strobe after the strobe cycle given."""
    while count:
        cycle += 1
        count -= tb.pattern_valid(cycle, speed, phase)
    return cycle


def terminate_cycle(start, lane, length, speed, phase):
    """Cycle whose word carries the /T/ of a frame whose /S/ word is taken at start."""
    return strobe_count(start, (lane + 8 + length) // 16, speed, phase)


def decision_cycle(sof, speed, phase):
    """Cycle in which a frame's fast-path request meets the arbiter: three cycles after the
    first receive valid after /S/ at 10G, after the third at 25G."""
    return strobe_count(sof, 1 if speed == SPEED_10G else 3, speed, phase) + 3


def idle_from(end, lane, speed, phase):
    """First decision cycle that finds the egress idle behind a /T/ taken at end. A /T/ in
    lanes 13 to 15 counts from the next strobe."""
    if lane >= TAIL_LANE:
        end = strobe_count(end, 1, speed, phase)
    return end + IDLE_AFTER


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in PORTS_10G}
    stimulus, rng = new_case("idle_egress_edge", ports, seed, speeds)
    for port, phase in RX_PHASES.items():
        stimulus.set_speed(port, stimulus.pcs[port]["speed"], rx_phase=phase)
    configure(stimulus)
    unicast_entries(stimulus, [egress for _, _, egress in PAIRS.values()]
                    + [SHARED["partner_egress"]])
    stimulus.go()

    tag = 0
    cycle = 40
    pairs = []
    for speed, (first, second, egress) in PAIRS.items():
        phase = stimulus.pcs[egress]["tx_phase"]
        for offset in OFFSETS:
            size = rng.choice(PREVIOUS_SIZES)
            sof = cycle + rng.randrange(tb.PATTERN_PERIOD)
            # The previous frame goes by the fast path, so its /T/ cycle follows from its SOF
            # whichever lane its /S/ took at the ingress
            start = tb.first_strobe(sof + tb.L_LAUNCH[speed], speed, phase)
            end = terminate_cycle(start, 8, size, speed, phase)
            data = packets.test_frame(station(egress), source(first), size, tag)
            previous = stimulus.frame(first, sof, data, lane=rng.choice((0, 8)))
            tag += 1
            data = packets.test_frame(station(egress), source(second), 64, tag)
            later = stimulus.frame(second, end + offset, data, lane=rng.choice((0, 8)))
            tag += 1
            pairs.append((previous, later, None))
            cycle += PAIR_CYCLES

    phase = stimulus.pcs[SHARED["egress"]]["tx_phase"]
    for offset in SHARED_OFFSETS:
        for with_partner in (False, True):
            size = rng.choice(PREVIOUS_SIZES)
            sof = cycle + rng.randrange(tb.PATTERN_PERIOD)
            start = tb.first_strobe(sof + tb.L_LAUNCH[SPEED_10G], SPEED_10G, phase)
            end = terminate_cycle(start, 8, size, SPEED_10G, phase)
            data = packets.test_frame(station(SHARED["egress"]), source(SHARED["first"]), size,
                                      tag)
            previous = stimulus.frame(SHARED["first"], sof, data, lane=rng.choice((0, 8)))
            tag += 1
            data = packets.test_frame(station(SHARED["egress"]), source(SHARED["second"]), 64,
                                      tag)
            later = stimulus.frame(SHARED["second"], end + offset, data, lane=rng.choice((0, 8)))
            tag += 1
            partner = None
            if with_partner:
                data = packets.test_frame(station(SHARED["partner_egress"]),
                                          source(SHARED["partner"]), 64, tag)
                partner = stimulus.frame(SHARED["partner"], end + offset, data,
                                         lane=rng.choice((0, 8)))
                tag += 1
            pairs.append((previous, later, partner))
            cycle += PAIR_CYCLES
    stimulus.notes["pairs"] = pairs
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 2000)
    return stimulus


def partner_port(copy):
    return copy.ingress ^ 1


def check(tally, expected, log, matcher, scenario):
    """Fast path exactly when the decision comes two cycles or more after the previous /T/."""
    departures = {copy.frame_id: (copy, frame) for copy, frame in matcher.matched}
    pcs = {int(port): values for port, values in scenario["pcs"].items()}
    swept = {}
    for previous, later, partner in scenario["notes"]["pairs"]:
        if previous not in departures or later not in departures:
            tally.check("edge", False, f"pair {previous}, {later} not both delivered")
            continue
        copy, frame = departures[previous]
        speed = copy.egress_speed
        phase = pcs[copy.egress]["tx_phase"]
        end = terminate_cycle(frame.cycle, frame.lane, len(frame.data), speed, phase)
        lane = (frame.lane + 8 + len(frame.data)) % 16
        later_copy, later_frame = departures[later]
        decided = decision_cycle(later_copy.sof_cycle, later_copy.ingress_speed,
                                 pcs[later_copy.ingress]["rx_phase"])
        if partner is not None and partner in log.rx and later_copy.ingress % 2:
            # The even port of the pair goes first when both first valids meet
            _, partner_sof, _ = log.rx[partner]
            if decision_cycle(partner_sof, SPEED_10G, pcs[partner_port(later_copy)]["rx_phase"]) \
                    == decided:
                decided += 1
        margin = decided - idle_from(end, lane, speed, phase)
        launch = tb.first_strobe(later_copy.sof_cycle + tb.L_LAUNCH[later_copy.ingress_speed],
                                 speed, phase)
        fast = later_frame.cycle == launch and later_frame.lane == 8
        swept.setdefault(speed, {}).setdefault(margin + IDLE_AFTER, set()).add(fast)
        tally.check("edge", fast == (margin >= 0), f"frame {later} to port {copy.egress}: "
                    f"decided at {decided}, {margin + IDLE_AFTER} cycles after the /T/ of frame "
                    f"{previous} (lane {lane}), /S/ taken at {later_frame.cycle} lane "
                    f"{later_frame.lane}, launch cycle {launch}, fast path owed "
                    f"{margin >= 0}")
    for speed, outcomes in sorted(swept.items()):
        fast = sorted(distance for distance, went in outcomes.items() if True in went)
        queued = sorted(distance for distance, went in outcomes.items() if False in went)
        print(f"{'25G' if speed == SPEED_25G else '10G'} decision minus previous /T/: fast at "
              f"{fast}, queued at {queued}")
