"""Outcome of the copies in flight when a COMMIT changes a port's speed."""

from . import registers as reg
from . import timebase as tb

SENT = "sent"
HELD = "held"
# A frame whose /S/ falls fewer than this many cycles after the /S/ of the frame that raised
# its port's receive speed to 25G takes no fast path
RISE_WINDOW = 4096


class ReceiveRise:
    """Frames of a port that follow its receive side's rise from 10G to 25G."""

    def __init__(self):
        self.last_speed = {}
        self.rise = {}

    def observe(self, port, sof, speed):
        """True when the frame takes no fast path. Every frame of the port passes here in SOF
        order, dropped ones included."""
        if speed == tb.SPEED_25G and self.last_speed.get(port) == tb.SPEED_10G:
            self.rise[port] = sof
        self.last_speed[port] = speed
        return port in self.rise and sof - self.rise[port] < RISE_WINDOW


class SpeedChange:
    """A COMMIT that moved one port to another speed."""

    def __init__(self, port, write_cycle, committed, old, new):
        self.port = port
        self.write_cycle = write_cycle
        # First cycle of the committed set
        self.committed = committed
        self.old = old
        self.new = new


def speed_changes(expected, log):
    """Every change of a port's committed speed, in cycle order."""
    changes = []
    for port, history in expected.switch.tx_history.items():
        speed = None
        for cycle, settings in history:
            if speed is not None and settings.speed != speed:
                taken = None
                for index, (_, done, address, data, _) in enumerate(log.writes):
                    if address == reg.COMMIT and data & 1 and done == cycle:
                        taken = log.write_taken[index]
                write_cycle = cycle - 2 if taken is None else taken
                changes.append(SpeedChange(port, write_cycle, write_cycle + 2, speed,
                                           settings.speed))
            speed = settings.speed
    return sorted(changes, key=lambda change: change.committed)


def pattern_switches(log, side):
    """Cycles at which each port's PCS model took a new speed, in order."""
    switches = {}
    for port, cycle, speed in log.pcs_speed[side]:
        switches.setdefault(port, []).append((cycle, speed))
    return switches


def speed_at(switches, port, cycle, initial):
    speed = initial
    for start, new in switches.get(port, ()):
        if start <= cycle:
            speed = new
    return speed


def launch_strobe(copy, switches, phase, initial):
    """First strobe of the egress at or after the launch cycle, on the pattern in force."""
    cycle = copy.sof_cycle + tb.L_LAUNCH[copy.ingress_speed]
    while not tb.pattern_valid(cycle, speed_at(switches, copy.egress, cycle, initial), phase):
        cycle += 1
    return cycle


def decision_cycle(copy, rx_phase):
    return (tb.strobe_after(copy.sof_cycle, tb.DECISION_VALID[copy.ingress_speed],
                            copy.ingress_speed, rx_phase) + tb.DECISION_DELAY)


def copy_outcome(copy, change, decision):
    """Outcome of a copy whose egress speed is committed after its SOF, and the copy's kind.

    The fast path needs the egress committed to the ingress speed in cycles D - 2 and D - 1,
    so a commit in force by D - 1 sends the copy from the buffer, stored when its egress is
    then faster than its ingress. A fast-path copy of a 10G frame whose egress is committed to
    25G from D to the cycle before its launch cycle L is held until its end or 448 words are
    in the egress FIFO, leaves whole at 25G and is counted. Every other fast-path copy leaves
    at its launch strobe, on the pattern in force then. A copy read from the buffer is never
    dropped, and is stored when its egress turned faster than its ingress by its decision,
    since no read can begin before that.
    """
    faster = change.new > copy.ingress_speed
    launch_cycle = copy.sof_cycle + tb.L_LAUNCH[copy.ingress_speed]
    if copy.fast:
        if change.committed <= decision - 1:
            return SENT, ("stored" if faster else "buffered")
        if faster and change.committed <= launch_cycle - 1:
            return HELD, "held"
        return SENT, "fast"
    if copy.store_after is not None:
        return SENT, "stored-kept"
    if faster and change.committed <= decision:
        return SENT, "stored"
    return SENT, ("raised" if faster else "buffered")


def ingress_moved(copy, changes, decision):
    """True when the copy's ingress port is committed away from the frame's speed in D - 2."""
    speed = copy.ingress_speed
    for change in changes:
        if change.port == copy.ingress and copy.sof_cycle < change.committed <= decision - 2:
            speed = change.new
    return speed != copy.ingress_speed


def lowered_while_stored(copy, changes):
    """The first change that commits a stored copy's egress down to its ingress speed after
    the frame's SOF, when the copy was stored only because its egress was faster.

    The interface allows cut-through from the buffer when the egress is not faster than the
    ingress but does not say in which cycle the speeds are compared, so such a copy may still
    wait for its frame's end or leave cut through once the lower speed is committed.
    """
    if not getattr(copy, "ingress_cut", 0) or copy.egress_speed <= copy.ingress_speed:
        return None
    later = [change for change in changes
             if change.port == copy.egress and change.committed > copy.sof_cycle]
    if later and later[0].new <= copy.ingress_speed:
        return later[0]
    return None


def apply(expected, log, scenario):
    """Turns the model's copies into their outcomes under the speed changes of the run.

    Every copy of a good frame still leaves. A bad frame's fast-path copy that the change
    sends to the buffer follows the rule of bad frames there: stored, it is dropped, and cut
    through from the buffer, it may be stomped or dropped. The count of held copies of each
    ingress goes to expected.speed_holds.
    """
    changes = speed_changes(expected, log)
    tx_switches = pattern_switches(log, "tx")
    tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    rx_phase = {int(port): pcs["rx_phase"] for port, pcs in scenario["pcs"].items()}
    initial = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}
    expected.speed_holds = {}
    expected.speed_holds_maybe = {}
    expected.speed_outcomes = []
    dropped = []
    for copy in expected.copies:
        if copy.ingress >= expected.num_ports:
            continue
        decision = decision_cycle(copy, rx_phase.get(copy.ingress, 0))
        if copy.fast and ingress_moved(copy, changes, decision):
            # The fast path also needs the ingress port committed to the frame's own speed in
            # cycle D - 2, so the copy is read from the buffer
            copy.speed_kind = "buffered"
            copy.fast = False
            copy.fixed_cycle = None
            if copy.bad:
                copy.must = False
        later = [change for change in changes if change.port == copy.egress
                 and change.committed > copy.sof_cycle]
        if getattr(copy, "fast_by_change", False):
            # The change that brought the egress to the frame's speed made the copy fast, so
            # only a change from its decision on can still hold it
            later = [change for change in later if change.committed >= decision]
            copy.speed_kind = "fast-late"
            if not later:
                copy.fixed_cycle = launch_strobe(copy, tx_switches, tx_phase.get(copy.egress, 0),
                                                 initial.get(copy.egress, 1))
                expected.speed_outcomes.append((copy, SENT))
                continue
        if not later:
            continue
        change = later[0]
        outcome, kind = copy_outcome(copy, change, decision)
        if kind == "stored-kept" and scenario.get("notes", {}).get("store_either"):
            lowered = lowered_while_stored(copy, later)
            if lowered is not None:
                kind = "stored-or-cut"
                copy.store_after = None
                copy.cut_after = lowered.committed
        copy.speed_kind = kind
        copy.speed_change = change
        expected.speed_outcomes.append((copy, outcome))
        if outcome == HELD:
            # The hold is taken in the cycle before the launch cycle L. A stop of the egress
            # from before L - 1 discards the copy unheld, and in L - 1 or L either may come
            # first
            launch_cycle = copy.sof_cycle + tb.L_LAUNCH[copy.ingress_speed]
            stops = [start for port, start, end in expected.stopped
                     if port == copy.egress and copy.sof_cycle < start <= launch_cycle
                     and end >= start]
            if stops and min(stops) < launch_cycle - 1:
                pass
            elif stops:
                expected.speed_holds_maybe[copy.ingress] = \
                    expected.speed_holds_maybe.get(copy.ingress, 0) + 1
            else:
                expected.speed_holds[copy.ingress] = expected.speed_holds.get(copy.ingress, 0) + 1
        if kind in ("stored", "buffered", "held"):
            copy.fast = False
            copy.fixed_cycle = None
        if kind == "stored":
            copy.store_after = log.rx_end.get(copy.frame_id, copy.sof_cycle)
            if copy.bad:
                dropped.append(copy)
        elif kind == "buffered" and copy.bad:
            copy.must = False
        if kind == "fast":
            launch = launch_strobe(copy, tx_switches, tx_phase.get(copy.egress, 0),
                                   initial.get(copy.egress, 1))
            if speed_at(tx_switches, copy.egress, launch, initial.get(copy.egress, 1)) != \
                    copy.ingress_speed:
                # Leaves at the new, lower speed on the launch rule's strobe, which the case
                # checks apart from the latency bound of same-speed pairs
                copy.speed_kind = "fast-new"
                copy.speed_launch = launch
                copy.fixed_cycle = None
            elif copy.fixed_cycle is not None:
                copy.fixed_cycle = launch
    # A stored copy of a bad frame is never sent
    if dropped:
        expected.copies = [copy for copy in expected.copies
                           if not any(copy is gone for gone in dropped)]


def tail_strobe(frame, switches, initial, phase):
    """Strobe that counts for a capture's /T/ in the fast path's idle rule: the one that takes
    the word holding /T/, or the next one when /T/ is in lane 13 or above."""
    speed = speed_at(switches, frame.port, frame.cycle, initial.get(frame.port, 1))
    position = frame.lane + 8 + len(frame.data) + int(frame.error)
    tail = tb.strobe_after(frame.cycle, position // 16, speed, phase)
    if position % 16 >= 13:
        tail = tb.strobe_after(tail, 1, speed, phase)
    return tail


def committed_speed(changes, port, cycle, initial):
    speed = initial.get(port, 1)
    for change in changes:
        if change.port == port and change.committed <= cycle:
            speed = change.new
    return speed


def reconcile_with_pins(expected, log, scenario):
    """Fast-path grants judged by the captures where the model's idle estimate cannot be sure.

    Under random traffic the model's estimate of when an egress turns idle can be off, so it
    can take a copy for fast that the pins show was not (an earlier capture still had its /T/
    to send at D - 2) or for buffered when it may have been fast. A copy that the pins show
    busy loses its fixed cycle and any hold the model gave it, and a copy that may have been
    fast, of a 10G frame whose egress was committed to 25G from D to L - 1, may add one to
    CNT_SPEED_HOLD. The allowed spread of each ingress's count goes to
    expected.speed_hold_range as (fewer, more).
    """
    changes = speed_changes(expected, log)
    switches = pattern_switches(log, "tx")
    initial = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}
    tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    cut = {int(port): value for port, value in scenario["notes"].get("cut", {}).items()}
    tails = {}
    for frame in log.tx:
        tails.setdefault(frame.port, []).append(
            (frame.cycle, tail_strobe(frame, switches, initial, tx_phase.get(frame.port, 0))))
    spread = {}
    for copy in expected.copies:
        if copy.ingress >= expected.num_ports or not hasattr(copy, "decided"):
            continue
        earliest = copy.decided
        # A 10G lookup that waits for the other port of its pair decides a cycle later
        latest = copy.decided + (copy.ingress_speed == tb.SPEED_10G)
        busy = [tail for start, tail in tails.get(copy.egress, ()) if start < earliest]
        surely_busy = any(tail > latest - 1 for tail in busy)
        maybe_busy = any(tail > earliest - 3 for tail in busy)
        held = getattr(copy, "speed_held", False) or getattr(copy, "speed_kind", None) == "held"
        fewer, more = spread.get(copy.ingress, (0, 0))
        if (copy.fast or held) and surely_busy:
            copy.fast = False
            copy.fixed_cycle = None
            copy.pins_busy = True
            fewer += held
        elif (copy.fast or held) and maybe_busy:
            copy.fixed_cycle = None
            fewer += held
        elif not copy.fast and not held and not surely_busy and cut.get(copy.ingress):
            launch = copy.sof_cycle + tb.L_LAUNCH[copy.ingress_speed] - 1
            same = all(committed_speed(changes, copy.egress, cycle, initial) == copy.ingress_speed
                       for cycle in (earliest - 2, earliest - 1))
            raised = copy.ingress_speed == tb.SPEED_10G and any(
                change.port == copy.egress and earliest <= change.committed <= launch
                and change.new == tb.SPEED_25G for change in changes)
            if same and raised:
                more += 1
        spread[copy.ingress] = (fewer, more)
    expected.speed_hold_range = spread
