"""Trials shared by the speed sweeps: a port's speed committed at a swept cycle of a copy's life."""

from common import SPEED_10G, SPEED_25G, frame_cycles
from model import registers as reg
from model import timebase as tb
from model import speed as speed_rule

JUMBO = 9216
# Cycles from the first shadow write of a round to its COMMIT, room for the writes before it
COMMIT_AFTER_WRITES = 30
# Cycles after the last copy of a round should have left before the next round starts, and
# the length of a quiet round
SETTLE = 40
QUIET_ROUND = 12
# Prefill factor k by (ingress, egress) speed, with the raised rows of an egress committed to
# 25G after the read began at 10G, and the cap in words
PREFILL_ROWS = {(SPEED_25G, SPEED_25G): (12,), (SPEED_25G, SPEED_10G): (10,),
                (SPEED_10G, SPEED_25G): (7, 10), (SPEED_10G, SPEED_10G): (1,)}
PREFILL_CAP = 448
# Raised rows: a 25G ingress in sixty-fourths with its own cap, a 10G ingress in sixteenths
RAISED_FAST_64THS = 53
RAISED_SLOW = 10
RAISED_CAP = 488
# Cycles of slack in the earliest departure, for the lane of /S/ and the header's cycle
PREFILL_SLACK = 2
# Factors of the copies that a cut-through ingress of each speed reads from its buffer
PREFILL_ROWS_FROM = {SPEED_10G: (1, 10), SPEED_25G: (12, 10)}

# Trials of each side in a round, as (mode, multicast, event): the cut-through ingress's
# unicast copy beside the store-and-forward ingress's, or one multicast frame
FAST_UC = (("fast", False, "due"), ("stored", False, "due"))
CUT_UC = (("cut", False, "due"), ("stored", False, "end"))
FAST_MC = (("fast", True, "due"),)
CUT_MC = (("cut", True, "due"),)
STORED_MC = (("stored", True, "due"),)
LONG_FAST_UC = (("fast", False, "due"), ("stored", False, "end"))
LONG_CUT_UC = (("cut", False, "prefill"), ("stored", False, "end"))
# Rows of (size, lanes, offsets from each lane's event), shared by both sweeps
SCHEDULE = (
    (64, FAST_UC, range(-8, 46)),
    (64, CUT_UC, range(-8, 46, 2)),
    (64, FAST_MC, range(-7, 46, 2)),
    (64, CUT_MC, range(-8, 46, 3)),
    (64, STORED_MC, range(-7, 46, 3)),
    (65, FAST_UC, range(-8, 46, 4)),
    (65, CUT_UC, range(-7, 46, 4)),
    (65, FAST_MC, range(-6, 46, 5)),
    (65, CUT_MC, range(-8, 46, 6)),
    (65, STORED_MC, range(-6, 46, 6)),
    (1518, LONG_FAST_UC, range(2, 16, 3)),
    (1518, LONG_CUT_UC, (-1, 2, 5)),
    (1518, (("fast", True, "due"),), (5, 10)),
    (1518, (("cut", True, "prefill"),), (2,)),
    (1518, (("stored", True, "end"),), (4,)),
    (JUMBO, LONG_FAST_UC, (9,)),
    (JUMBO, (("fast", True, "due"),), (6,)),
    (JUMBO, (("cut", True, "prefill"),), (2,)),
    (JUMBO, (("stored", True, "end"),), (4,)),
)




def mtu_for(size):
    """MTU of the ingresses while frames of a size are swept: the default up to 1,518 bytes."""
    return 1518 if size <= 1518 else 9216


def set_mtu(stimulus, ports, mtu, cycle):
    """Commits a new MTU for ports with no traffic; returns the cycle after it."""
    for port in ports:
        stimulus.write(reg.port_reg(port, reg.PORT_MTU), mtu, cycle=cycle)
    stimulus.write(reg.COMMIT, 1, cycle=cycle + 20)
    return cycle + 80


def prefill_words(mtu, factor):
    whole = (mtu + 31) >> 4
    return min(whole, ((whole * factor + 15) >> 4) + 8, PREFILL_CAP)


def raised_prefill(mtu, ingress_speed):
    """Prefill of a copy whose egress went to 25G after its read began at 10G."""
    whole = (mtu + 31) >> 4
    if ingress_speed == SPEED_25G:
        return min(whole, ((whole * RAISED_FAST_64THS + 63) >> 6) + 8, RAISED_CAP)
    return min(whole, ((whole * RAISED_SLOW + 15) >> 4) + 8, PREFILL_CAP)


def arrival_cycles(words, speed):
    """Cycles from SOF until the given number of frame words has come in."""
    return int((8 + words * 16) / tb.bytes_per_cycle(speed)) + 1


def event_cycle(event, size, in_speed, mtu):
    """Cycle of a copy's event counted from its frame's due cycle: the decision and fast-path
    /S/ ("due", 0), the frame's end ("end"), by which a stored copy's read begins and a
    cut-through copy's last read is done, and the cycle in which the prefill of a buffered
    cut-through copy at the ingress's own speed has come in ("prefill")."""
    arrival = frame_cycles(size, in_speed)
    if event == "due":
        return 0
    if event == "end":
        return arrival
    prefill = prefill_words(mtu, PREFILL_ROWS_FROM[in_speed][0])
    return min(arrival, arrival_cycles(prefill - 1, in_speed))


def schedule_rounds(schedule, sides, make_trial):
    """Rounds of trials from a schedule of (size, lanes, offsets) rows. lanes names the trials
    of each side in a round as (mode, multicast, event), and each offset counts from that event
    of the side's frame. make_trial(side, size, mode, multicast, offset) gives a side's trial,
    or None where that side skips the offset."""
    rounds = []
    for size, lanes, offsets in schedule:
        for offset in offsets:
            trials = []
            for side, values in sides.items():
                for mode, multicast, event in lanes:
                    start = event_cycle(event, size, values["speed"], mtu_for(size))
                    trial = make_trial(side, size, mode, multicast, start + offset)
                    if trial is not None:
                        trials.append(trial)
            if trials:
                rounds.append(trials)
    return rounds


class Trial:
    """One frame under test: its ingress and speed, size, whether a lead frame to the same
    egresses goes first, the COMMIT's offset from its due cycle, and its frame builder."""

    def __init__(self, ingress, speed, size, lead, offset, make):
        self.ingress = ingress
        self.speed = speed
        self.size = size
        self.lead = lead
        self.offset = offset
        self.make = make


def run_rounds(stimulus, rng, rounds, changing, ingresses, follow=None):
    """Sends rounds of trials. Each round is one COMMIT that flips the speed of every port in
    changing ({port: (speed, cut)}) and the trials placed around it, and a quiet round then
    flips them back. follow(trial, new_speed, tag) may give (data, lane) of frames that the
    trial's ingress sends at its new speed once the COMMIT is in force. Returns the cycle
    after the last round."""
    tag = 0
    cycle = 40
    speed = {port: value[0] for port, value in changing.items()}
    mtu = None

    def flip(start):
        for port, (_, cut) in sorted(changing.items()):
            speed[port] = 1 - speed[port]
            stimulus.write(reg.port_reg(port, reg.PORT_CFG), speed[port] | (cut << 1),
                           cycle=start)
        for port in sorted(changing):
            stimulus.change_speed_at_gap(port, speed[port], start + COMMIT_AFTER_WRITES)
        stimulus.write(reg.COMMIT, 1, cycle=start + COMMIT_AFTER_WRITES)
        return start + COMMIT_AFTER_WRITES

    for trials in rounds:
        size = max(trial.size for trial in trials)
        if mtu_for(size) != mtu:
            if mtu is not None:
                cycle = set_mtu(stimulus, ingresses, mtu_for(size), cycle)
            mtu = mtu_for(size)
        reach = max(trial.offset + trial.lead * frame_cycles(trial.size, trial.speed)
                    for trial in trials)
        commit = cycle + max(COMMIT_AFTER_WRITES, reach)
        flip(commit - COMMIT_AFTER_WRITES)
        end = commit + SETTLE
        for trial in trials:
            length = frame_cycles(trial.size, trial.speed)
            due = commit - trial.offset - trial.lead * length
            for _ in range(1 + trial.lead):
                stimulus.frame(trial.ingress, due, trial.make(tag), lane=rng.choice((0, 8)))
                tag += 1
                due += length
            if follow is not None:
                new_speed = 1 - trial.speed
                due = max(due, commit + COMMIT_AFTER_WRITES)
                for data, lane in follow(trial, new_speed, tag):
                    stimulus.frame(trial.ingress, due, data, lane=lane)
                    tag += 1
                    due += frame_cycles(len(data) + 4, new_speed)
            end = max(end, due + frame_cycles(trial.size, SPEED_10G) + SETTLE)
        cycle = flip(end) + QUIET_ROUND
    stimulus.notes["rounds"] = len(rounds)
    stimulus.notes["max_cycles"] = cycle + 20000
    return cycle


SPEED_NAMES = {SPEED_10G: "10G", SPEED_25G: "25G"}


def outcome_summary(expected):
    """Count of each (copy kind, outcome) that the speed rule gave."""
    counts = {}
    for copy, outcome in getattr(expected, "speed_outcomes", ()):
        key = (copy.speed_kind, outcome)
        counts[key] = counts.get(key, 0) + 1
    return counts


def check_launch(tally, matcher):
    """A fast-path copy that leaves at its egress's new speed takes the launch rule's strobe."""
    for copy, frame in matcher.matched:
        if getattr(copy, "speed_kind", None) == "fast-new":
            tally.check("speed-launch", frame.cycle == copy.speed_launch,
                        f"frame {copy.frame_id} {copy.ingress}->{copy.egress}: /S/ at "
                        f"{frame.cycle}, launch rule gives {copy.speed_launch} "
                        f"(SOF {copy.sof_cycle}, COMMIT write {copy.speed_change.write_cycle})")


def check_reached(tally, expected, wanted):
    """Every window of the rule that the sweep is meant to reach was reached."""
    counts = outcome_summary(expected)
    for key in wanted:
        tally.check("sweep", counts.get(key, 0) > 0, f"no copy of kind {key[0]} with outcome "
                    f"{key[1]}")
    print("speed rule outcomes: " + ", ".join(f"{kind} {outcome} {count}" for
                                             (kind, outcome), count in sorted(counts.items())))


def earliest_departure(copy, eof, speed):
    """Cycle before which a copy read from the buffer cannot leave at the given speed: the
    smallest prefill any row allows it must first have arrived, or the frame's end. A held
    fast-path copy waits for 448 words."""
    whole = (copy.ingress_mtu + 31) >> 4
    prefill = min(min(whole, ((whole * factor + 15) >> 4) + 8, PREFILL_CAP)
                  for factor in PREFILL_ROWS[(copy.ingress_speed, speed)])
    if speed == SPEED_25G:
        prefill = min(prefill, raised_prefill(copy.ingress_mtu, copy.ingress_speed))
    if getattr(copy, "speed_kind", None) == "held":
        prefill = PREFILL_CAP
    arrival = copy.sof_cycle + int((8 + (prefill - 1) * 16) / tb.bytes_per_cycle(
        copy.ingress_speed))
    return min(eof, arrival) - PREFILL_SLACK


def check_prefill(tally, expected, log, matcher, scenario):
    """No copy read from the buffer leaves before its prefill at its leaving speed, the speed
    of the pattern that sends it, can be in."""
    switches = speed_rule.pattern_switches(log, "tx")
    initial = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}
    checked = 0
    for copy, frame in matcher.matched:
        if copy.fast or copy.ingress >= expected.num_ports:
            continue
        eof = log.rx_end.get(copy.frame_id, copy.sof_cycle)
        speed = speed_rule.speed_at(switches, frame.port, frame.cycle, initial[frame.port])
        bound = earliest_departure(copy, eof, speed)
        checked += 1
        tally.check("prefill", frame.cycle >= bound,
                    f"frame {copy.frame_id} {copy.ingress}->{copy.egress} at "
                    f"{SPEED_NAMES[speed]}: /S/ at {frame.cycle}, before {bound}, "
                    f"when its prefill can first be in (SOF {copy.sof_cycle}, end {eof})")
    print(f"copies read from the buffer held to their prefill: {checked}")
