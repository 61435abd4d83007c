"""Replays a run's stimulus through the switch model in cycle order."""

import bisect
import copy as copying

from . import registers as reg
from . import timebase as tb
from . import speed
from .learning import EVENT_FULL, EVENT_LEARNED, Ambiguous, decode_event
from .stimulus import CONTROL_END, START_INSIDE
from .switch import NEAR_REQUEST, Switch
from .timekeeping import TimeKeeping

# Cycles a frame may still sit in the switch after its last byte arrived
RESET_SLACK = 400
# Cycles a queued copy may leave later than the model's schedule of its egress
QUEUE_MARGIN = 2000
# Cycles from a frame's SOF to its lookup, at most
LOOKUP_LEAD = 40
# Cycles past the model's end of a copy that met a table command in which its egress may
# still be busy with it
EITHER_SLACK = 200
# First /S/ cycle that takes the receive settings of a COMMIT, from its write cycle
RECEIVE_COMMIT = 3
# Cycles before and after a FORWARD_CTRL write's response in which a frame's /S/ may put its
# early and final decisions on either side of the write
FORWARD_BEFORE = 24
FORWARD_AFTER = 4
# A queued copy is surely still in its queue at a stop while the fast-path copy ahead of it on
# its egress has at least this many cycles left on the wire. The next copy of an egress is
# granted no sooner than four words before the end of the copy ahead, which a same-speed
# fast-path copy reaches a few cycles before its last byte leaves.
STOP_QUEUED_LEAD = 64
# Cycles by which a frame whose /S/ ends the frame before it, or follows such a /S/ in the next
# cycle, may be decided later than the table of decision cycles gives, by ingress speed
LATE_AFTER_INSIDE = {tb.SPEED_10G: 1, tb.SPEED_25G: 4}


class Expected:
    def __init__(self, scenario, log):
        self.num_ports = scenario["num_ports"]
        self.frames = {frame["id"]: frame for frame in scenario["frames"]}
        self.injects = {inject["id"]: inject for inject in scenario["injects"]}
        tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
        rx_phase = {int(port): pcs["rx_phase"] for port, pcs in scenario["pcs"].items()}
        self.switch = Switch(self.num_ports, tx_phase, rx_phase)
        self.switch.defer_receive_commit = True
        self.switch.defer_writeback = True
        self.switch.unsure_early_launch = bool(scenario.get("notes", {}).get("unsure_early_launch"))
        self.switch.verdict_before_decision = bool(
            scenario.get("notes", {}).get("verdict_before_decision"))
        if scenario.get("notes", {}).get("speed_rule"):
            self.switch.receive_rise = speed.ReceiveRise()
        self.copies = []
        self.cpu_copies = []
        self.read_checks = []
        self.table_polls = []
        self.results = {}
        self.ambiguities = []
        # (cycle, status, static bit of the entry found) of each table command
        self.table_results = []
        # Packets from the CPU that a stop of the CPU port surely cut
        self.inject_cut = []
        self.releases = [release for _, release in log.resets]
        self.block_windows = [(start, release) for start, release in log.resets[1:]]
        self.port_windows = self.soft_reset_windows(log)
        # A case may hold port stops to their exact cycles: stopped from the cycle of the stop
        # write's response and running again from that of the restart write's, both two cycles
        # after their write cycles
        self.stop_rule = bool(scenario.get("notes", {}).get("stop_rule"))
        self.stopped = self.stopped_windows(log)
        self.init_windows = self.before_init(log)
        # A case may hold frames that start right after a port restarts to the normal rules
        self.restart_slack = 0 if scenario.get("notes", {}).get("strict_restart") else 40
        # A case may send frames whose lookup meets a table command, where the order is free
        self.table_windows = []
        if scenario.get("notes", {}).get("table_either"):
            self.table_windows = self.command_windows(log)
        # With table_either_exact a frame is loosened only where the two sides of a command
        # give it different copies, and a copy of the other side is kept wherever it differs
        self.table_exact = bool(scenario.get("notes", {}).get("table_either_exact"))
        self.either = {}
        # Both results of each frame that met a command, and whether every copy of both was
        # required before they were loosened
        self.either_results = {}
        self.either_must = {}
        self.pending = []
        # A case may send frames whose two decisions straddle a FORWARD_CTRL write
        self.forward_changes = []
        if scenario.get("notes", {}).get("forward_either"):
            self.forward_changes = self.forward_writes(log)
        # A case may hold the decisions of frames started inside a frame to the interface's
        # allowance, which widens the cycles in which two requests for one egress may meet
        self.late = {}
        if scenario.get("notes", {}).get("late_after_inside"):
            self.late = self.late_decisions(scenario, log)
        self.time = TimeKeeping(log)
        self.switch.learning.outcomes = self.reported_outcomes(log)
        self.replay(scenario, log)
        if scenario.get("notes", {}).get("speed_rule"):
            speed.apply(self, log, scenario)
        # A case may judge the fast path's idle rule by the captures where the model's own
        # estimate cannot be sure
        self.speed_hold_range = {}
        if scenario.get("notes", {}).get("idle_from_pins"):
            speed.reconcile_with_pins(self, log, scenario)

    def stopped_windows(self, log):
        """(port, start, end) in which a port is surely stopped: from the response of the
        write that stops it to the issue of the write that restarts it."""
        windows = []
        open_since = {}
        for issue, done, address, data, _ in log.writes:
            if not reg.PORT_BASE <= address < reg.CNT_BASE:
                continue
            port, offset = divmod(address - reg.PORT_BASE, reg.PORT_STRIDE)
            if offset != reg.PORT_CTRL:
                continue
            quiet = (data & 2) or not (data & 1)
            if quiet and port not in open_since:
                open_since[port] = done
            elif not quiet and port in open_since:
                windows.append((port, open_since.pop(port), done if self.stop_rule else issue))
        windows += [(port, start, 10**12) for port, start in open_since.items()]
        return windows

    @staticmethod
    def before_init(log):
        """(release, cycle) for every block reset, where init_done was still clear up to the
        cycle: the next to last read of the first poll of STATUS after the release."""
        windows = []
        for _, release in log.resets:
            polls = [(issue, done) for issue, done, address, *_ in log.polls
                     if address == reg.STATUS and issue >= release]
            if not polls:
                continue
            issue, done = min(polls)
            reads = [cycle for cycle, address in log.taken
                     if address == reg.STATUS and issue <= cycle <= done]
            # A poll that took one read says nothing about the cycles before it
            if len(reads) >= 2:
                windows.append((release, reads[-2]))
        return windows

    @staticmethod
    def command_windows(log):
        """(done, first, last) of each table command: a frame starting from first to last may
        look its entry up before or after the command's write."""
        windows = []
        for issue, done, address, *_ in log.writes:
            if address != reg.TBL_CMD:
                continue
            finish = min((end for _, end, polled, *_ in log.polls
                          if polled == reg.TBL_STATUS and end > done), default=done)
            windows.append((done, issue - LOOKUP_LEAD, finish + 5))
        return windows

    def tables(self):
        return (dict(self.switch.unicast), dict(self.switch.multicast), dict(self.switch.vlans))

    def alternative(self, model, tables, record, sof, lane8, eof):
        """Copies of a frame that looks up the other side of a table command."""
        model.unicast, model.multicast, model.vlans = (dict(table) for table in tables)
        result = model.receive(record, sof, lane8, eof)
        for copy in result["copies"]:
            copy.tx_history = self.switch.tx_history[copy.egress]
            self.departure_settings(copy)
        return result

    @staticmethod
    def same_copy(first, second):
        return (first.egress == second.egress and first.body == second.body
                and first.stomp == second.stomp and first.untagged == second.untagged
                and first.loose == second.loose)

    @staticmethod
    def cpu_outcome(result):
        cpu = result["cpu"]
        return None if cpu is None else (cpu.reason, cpu.vid, cpu.body)

    def merge(self, ident, result, other, other_before=False):
        """Either result may leave, whole: every copy of both becomes optional."""
        ports = {copy.egress for copy in result["copies"]}
        kept = {copy.egress: copy for copy in result["copies"]}
        if self.table_exact:
            if self.cpu_outcome(result) != self.cpu_outcome(other):
                self.ambiguities.append(f"frame {ident}: the CPU copy depends on the side of "
                                        "a table command")
            if (ports == {copy.egress for copy in other["copies"]}
                    and all(self.same_copy(kept[copy.egress], copy) for copy in other["copies"])):
                return
        self.either[ident] = (ports, {copy.egress for copy in other["copies"]})
        # Kept as the results before and after the command
        self.either_results[ident] = (other, result) if other_before else (result, other)
        self.either_must[ident] = all(copy.must for copy in result["copies"] + other["copies"])
        for copy in result["copies"] + other["copies"]:
            copy.must = False
            copy.fixed_cycle = None
        if self.table_exact:
            self.copies += [copy for copy in other["copies"] if copy.egress not in kept
                            or not self.same_copy(kept[copy.egress], copy)]
        else:
            self.copies += [copy for copy in other["copies"] if copy.egress not in ports]

    def unfix_after_either(self):
        """A frame that met a table command keeps either side's egresses busy, which the model's
        schedule follows for one side only. Copies of other frames to those egresses until the
        busier side has surely ended lose their fixed cycle, and a stomped fast-path copy among
        them may have been queued instead and dropped."""
        busy = {}
        for ident, (result, other) in self.either_results.items():
            for copy in result["copies"] + other["copies"]:
                end = getattr(copy, "model_end", copy.sof_cycle) + EITHER_SLACK
                busy.setdefault(copy.egress, []).append((copy.sof_cycle, end, ident))
        for copy in self.copies:
            for start, end, ident in busy.get(copy.egress, ()):
                if copy.frame_id != ident and start < copy.sof_cycle <= end:
                    copy.fixed_cycle = None
                    if copy.stomp and copy.fast:
                        copy.must = False
                    break

    def ignored(self, port, sof):
        """A frame that starts while its port is stopped, in a block reset or before init is not
        even counted."""
        if any(start <= sof < release for start, release in self.block_windows):
            return True
        if self.stop_rule:
            if any(window_port == port and start <= sof < end for window_port, start, end in
                   self.stopped):
                return True
        elif any(window_port == port and start < sof < end for window_port, start, end in
                 self.stopped):
            return True
        return any(release <= sof < first_poll for release, first_poll in self.init_windows)

    def cut_by_stop(self, port, sof, eof):
        """A frame still arriving when its port surely stopped ends as bad with a code error."""
        if self.stop_rule:
            return any(window_port == port and sof < start <= eof
                       for window_port, start, _ in self.stopped)
        return any(window_port == port and sof < start and start + 2 <= eof
                   for window_port, start, _ in self.stopped)

    def stop_outcomes(self, log):
        """Outcome of each frame of a port that stops after its /S/. A frame decided before the
        stop keeps the drops of its decision, and every copy that it left queued is dropped at
        its queue head and counted once in CNT_DROP_DISABLED of the ingress, unless its read was
        granted before the stop. A stop in the decision cycle may go either way, so every copy
        of such a frame is optional. Each result gets "stop" (cycle, decision cycle and phase)
        and "disabled", the least and most CNT_DROP_DISABLED that its copies may add. Copies
        surely still queued at the stop leave the expected copies."""
        dropped = set()
        for ident, result in self.results.items():
            if ident not in log.rx or result.get("ignored") or "decided" not in result:
                continue
            ingress, sof, _ = log.rx[ident]
            eof = log.rx_end.get(ident, sof)
            stops = [start for port, start, _ in self.stopped if port == ingress and start > sof]
            if not stops:
                continue
            stop = min(stops)
            decided = result["decided"]
            # A 10G lookup may wait a cycle for the other port of its pair
            latest = decided + (1 if result["speed"] == tb.SPEED_10G else 0)
            phase = "before" if stop < decided else "at" if stop <= latest else "after"
            result["stop"] = {"cycle": stop, "decided": decided, "phase": phase,
                              "cut": stop <= eof}
            queued = result.get("queued", {})
            if phase == "before":
                if stop <= eof:
                    result["disabled"] = (0, 0)
                continue
            if phase == "at":
                if stop <= eof:
                    result["disabled"] = (0, len(queued))
                    for copy in result["copies"]:
                        copy.must = False
                        copy.fixed_cycle = None
                continue
            sure = {egress for egress, behind in queued.items()
                    if behind is not None and behind >= stop + STOP_QUEUED_LEAD}
            result["disabled"] = (len(sure), len(queued))
            for copy in result["copies"]:
                if copy.egress in sure:
                    dropped.add(id(copy))
            result["copies"] = [copy for copy in result["copies"] if id(copy) not in dropped]
        self.copies = [copy for copy in self.copies if id(copy) not in dropped]

    def soft_reset_windows(self, log):
        """(port, start, end) where a port was disabled or in soft reset."""
        windows = []
        open_since = {}
        for _, done, address, data, _ in log.writes:
            if not reg.PORT_BASE <= address < reg.CNT_BASE:
                continue
            port, offset = divmod(address - reg.PORT_BASE, reg.PORT_STRIDE)
            if offset != reg.PORT_CTRL:
                continue
            quiet = (data & 2) or not (data & 1)
            if quiet and port not in open_since:
                open_since[port] = done
            elif not quiet and port in open_since:
                windows.append((port, open_since.pop(port), done))
        for port, start in open_since.items():
            windows.append((port, start, 10**12))
        return windows

    def near_block_reset(self, sof, end):
        return any(sof <= release + 40 and end + RESET_SLACK >= start
                   for start, release in self.block_windows)

    def queued_at_stop(self, copy):
        """A copy that may still be queued when its egress or ingress stops is dropped. The
        model's own schedule of the egress, with a margin, tells which are surely gone by then."""
        return any(window_port in (copy.egress, copy.ingress) and copy.sof_cycle < start
                   and getattr(copy, "model_end", 0) + QUEUE_MARGIN >= start
                   for window_port, start, _ in self.port_windows)

    def near_port_reset(self, port, sof, end):
        return any(window_port == port and sof <= finish + self.restart_slack
                   and end + RESET_SLACK >= start
                   for window_port, start, finish in self.port_windows)

    def replay(self, scenario, log):
        events = []
        for start, release in log.resets[1:]:
            events.append((start, 0, "reset", None))
        for index, (_, done, address, data, _) in enumerate(log.writes):
            events.append((done, 1, "write", (address, data)))
            if address == reg.COMMIT and data & 1:
                # A frame takes the receive set as it stood in the cycle before its /S/
                taken = log.write_taken[index] if index < len(log.write_taken) else None
                start = done + 1 if taken is None else max(taken + RECEIVE_COMMIT, done)
                events.append((start, 1, "receive_commit", None))
        checked_reads = [command for command in scenario["commands"] if command[0] == "rd"]
        aborted = {address for _, address in log.aborts}
        position = 0
        for index, (issue, done, address, data, response) in enumerate(log.reads):
            while (position < len(checked_reads) and checked_reads[position][3] != address
                   and checked_reads[position][3] in aborted):
                position += 1
            check = position < len(checked_reads) and checked_reads[position][4]
            position += 1
            taken = log.read_taken[index] if index < len(log.read_taken) else None
            events.append((issue, 2, "read", (address, data, response, check, issue, taken)))
        for ident, (port, sof, lane) in log.rx.items():
            events.append((sof, 3, "frame", (ident, sof, lane)))
        for ident, accept in log.injects.items():
            events.append((accept, 3, "inject", (ident, accept)))
        events.sort(key=lambda event: (event[0], event[1]))
        self.events = events
        self.status_seen = self.status_observations(log)
        self.log_writes = log.writes
        # Write-backs of table commands waiting for their completion, as (cycle, values, open,
        # cycle from which TBL_STATUS showed done), and the argument registers whose value the
        # model cannot tell, or cannot tell until the command is seen done
        self.writebacks = []
        self.unsure = set()
        self.settling = []

        for cycle, order, kind, payload in events:
            self.complete_commands(cycle, order)
            self.switch.now = cycle
            if kind == "reset":
                self.writebacks = []
                self.unsure = set()
                self.settling = []
                self.switch.reset()
            elif kind == "receive_commit":
                self.switch.commit_receive()
            elif kind == "write":
                before = self.tables() if payload[0] == reg.TBL_CMD else None
                self.switch.index_known = reg.TBL_INDEX not in self.unsure
                try:
                    self.switch.write(*payload, cycle)
                except Ambiguous as reason:
                    self.ambiguities.append(f"write at cycle {cycle}: {reason}")
                    self.switch.table_result = None
                if payload[0] == reg.TBL_CMD:
                    self.table_results.append((cycle, self.switch.table_result,
                                               self.switch.table_entry))
                    self.schedule_writeback(cycle)
                elif payload[0] in reg.STAGING:
                    self.argument_written(payload[0], cycle)
                if before is not None:
                    self.command_done(cycle, before)
            elif kind == "read":
                address, data, response, check, issue, taken = payload
                timed = None
                if check and reg.TB_CTRL <= address <= reg.TB_PPS_FRAC and taken is not None:
                    timed = self.time.read(address, taken)
                if check and address == reg.TBL_STATUS:
                    timed = self.table_status_read(issue)
                if timed is not None:
                    self.read_checks.append((issue, address, data, response, timed[0], timed[1],
                                             reg.RESP_OKAY))
                elif check:
                    value, mask, expected_response = self.switch.expected_read(address)
                    if address in self.unsure or any(
                            address in registers and cycle < shown
                            for registers, shown in self.settling):
                        mask = 0
                    self.read_checks.append((issue, address, data, response, value, mask,
                                             expected_response))
            elif kind == "frame":
                self.frame(log, *payload)
            elif kind == "inject":
                self.inject(log, *payload)
        self.complete_commands(10**15, 0)
        self.copies.sort(key=lambda copy: copy.sof_cycle)
        if self.stop_rule:
            self.stop_outcomes(log)
        self.frame_ends = log.rx_end
        self.hold_raised()
        self.unfix_contended()
        if self.table_exact:
            self.unfix_after_either()
        self.finish_events(log)

    @staticmethod
    def status_observations(log):
        """(cycle, busy) of every read of TBL_STATUS, each attempt of a poll on its own. A poll
        attempt that did not match found the command still busy."""
        seen = []
        for index, (issue, done, address, data, _) in enumerate(log.reads):
            if address == reg.TBL_STATUS:
                seen.append((issue, bool(data & 1)))
        taken = sorted(cycle for cycle, address in log.taken if address == reg.TBL_STATUS)
        for issue, done, address, data, _, matched in log.polls:
            if address != reg.TBL_STATUS:
                continue
            attempts = taken[bisect.bisect_left(taken, issue):bisect.bisect_right(taken, done)]
            for cycle in attempts[:-1]:
                seen.append((cycle, True))
            if attempts:
                seen.append((attempts[-1], bool(data & 1) or not matched))
        return sorted(seen)

    def schedule_writeback(self, cycle):
        """A command writes back its result when it completes, which lies after the last read
        of TBL_STATUS that found it busy and no later than the first that found it done. A
        command never seen on TBL_STATUS writes back at once."""
        values = dict(self.switch.table_writeback)
        left_open = dict(self.switch.table_open)
        following = min((done for _, done, address, *_ in self.log_writes
                         if address == reg.TBL_CMD and done > cycle), default=10**15)
        later = [item for item in self.status_seen if cycle < item[0] < following]
        done_at = next((seen for seen, busy in later if not busy), None)
        busy_until = max((seen for seen, busy in later
                          if busy and (done_at is None or seen < done_at)), default=cycle)
        if not later:
            done_at = cycle
        elif done_at is None:
            done_at = 10**15
        self.writebacks.append((busy_until, values, left_open, done_at, cycle))
        self.writebacks.sort(key=lambda item: item[0])

    def complete_commands(self, cycle, order):
        """Apply the write-backs of commands that completed before an event. Reads in the
        cycle of the last busy read of TBL_STATUS come first."""
        while self.writebacks and (self.writebacks[0][0], 2.5) < (cycle, order):
            busy_until, values, left_open, done_at, issued = self.writebacks.pop(0)
            for address, value in values.items():
                if value is None:
                    self.unsure.add(address)
                else:
                    self.switch.staging[address] = value & reg.STAGING_MASK[address]
                    self.unsure.discard(address)
            for address, value in left_open.items():
                if value is None or value != self.switch.staging[address]:
                    self.unsure.add(address)
            registers = set(values) | set(left_open)
            if done_at > busy_until:
                self.settling.append((registers, done_at))
            self.settling = [item for item in self.settling if item[1] > busy_until]

    def argument_written(self, address, cycle):
        """A write while the command's completion is unseen may come before or after its
        write-back; one after it leaves the register known again."""
        self.settling = [item for item in self.settling if item[1] > cycle]
        if any(address in registers for registers, _ in self.settling):
            self.unsure.add(address)
        elif not any(address in set(values) | set(left_open) and issued < cycle
                     for _, values, left_open, _, issued in self.writebacks):
            self.unsure.discard(address)

    @staticmethod
    def reported_outcomes(log):
        """First learned or table-full event of each address and port on the CPU stream."""
        outcomes = {}
        for beats in log.cpu_frames():
            if len(beats) == 1 and beats[0][1] >> 127:
                (kind, vid, mac, port, _), _ = decode_event(beats[0][1])
                if kind in (EVENT_LEARNED, EVENT_FULL):
                    outcomes.setdefault(((vid, mac), port), kind)
        return outcomes

    def table_result(self, cycle):
        """Expected status and entry of the last table command completed before a cycle."""
        # Commands complete in cycle order, so the last one before the cycle is found by bisection
        index = bisect.bisect_left(self.table_results, (cycle,), key=lambda item: item[:1])
        return tuple(self.table_results[index - 1][1:]) if index else (None, None)

    def table_status_read(self, cycle):
        status, static = self.table_result(cycle)
        if status is None:
            return None
        value = 0x2 | (status << 2)
        if static is None:
            return value, 0x1F
        return value | (1 << 8) | (static << 10), 0x51F

    def finish_events(self, log):
        """Events of the whole run; those a reset or a stopped CPU port may lose are optional."""
        last = log.end if log.end is not None else (log.timeout or 0)
        self.switch.learning.finish(last)
        self.events = self.switch.events
        for event in self.events:
            if self.near_block_reset(event.cycle, event.cycle) or \
                    self.near_port_reset(self.num_ports, event.cycle, event.cycle):
                event.must = False

    def command_done(self, cycle, before):
        """Frames that looked up before a command may have seen it: finish their other side."""
        self.command_before = getattr(self, "command_before", {})
        self.command_before[cycle] = before
        waiting = [item for item in self.pending if item[0] == cycle]
        self.pending = [item for item in self.pending if item[0] != cycle]
        for _, ident, model, arguments, result in waiting:
            self.merge(ident, result, self.alternative(model, self.tables(), *arguments))

    def hold_raised(self):
        """Speed commits between a fast-path copy's SOF and its launch cycle, which the model
        sees only after the frame. The fast path needs the egress at the ingress speed in the
        two cycles before the decision, and a copy of a 10G frame whose egress is committed to
        25G from the decision to the cycle before its launch cycle is held to the prefill rule."""
        for copy in self.copies:
            history = [(cycle, settings.speed) for cycle, settings in
                       getattr(copy, "tx_history", ()) if cycle > copy.sof_cycle]

            def speed_at(when, copy=copy, history=history):
                speed = copy.egress_speed
                for cycle, value in history:
                    if cycle <= when:
                        speed = value
                return speed

            # A copy whose egress was at the other speed at SOF takes the fast path when the
            # egress is committed to the frame's speed in D - 2 and D - 1 and it was idle
            if (getattr(copy, "fast_but_speed", False) and not copy.fast
                    and speed_at(copy.decided - 2) == copy.ingress_speed
                    and speed_at(copy.decided - 1) == copy.ingress_speed):
                copy.fast = True
                copy.fast_by_change = True
                copy.store_after = None
                copy.fast_decided = copy.decided
                copy.rx_eof = self.frame_ends.get(copy.frame_id, copy.sof_cycle)
                copy.fixed_cycle = tb.first_strobe(copy.sof_cycle
                                                   + tb.L_LAUNCH[copy.ingress_speed],
                                                   copy.ingress_speed,
                                                   self.switch.tx_phase.get(copy.egress, 0))
            decided = getattr(copy, "fast_decided", None)
            if decided is None:
                continue

            if (speed_at(decided - 2) != copy.ingress_speed
                    or speed_at(decided - 1) != copy.ingress_speed):
                copy.fixed_cycle = None
                copy.fast_decided = None
                if speed_at(decided - 1) > copy.ingress_speed:
                    copy.store_after = copy.rx_eof
                continue
            last = copy.sof_cycle + tb.L_LAUNCH[tb.SPEED_10G] - 1
            if copy.ingress_speed == tb.SPEED_10G and any(
                    speed_at(cycle) == tb.SPEED_25G for cycle in range(decided, last + 1)):
                copy.fixed_cycle = None
                copy.speed_held = True
                # The hold is taken in L - 1. A stop of the egress from before that cycle
                # discards the copy unheld, and in L - 1 or L either may come first.
                launch_cycle = copy.sof_cycle + tb.L_LAUNCH[copy.ingress_speed]
                stops = [start for port, start, _ in self.stopped
                         if port == copy.egress and copy.sof_cycle < start <= launch_cycle]
                result = self.results[copy.frame_id]
                if stops and min(stops) < launch_cycle - 1:
                    continue
                if stops:
                    result["speed_holds_maybe"] = result.get("speed_holds_maybe", 0) + 1
                else:
                    result["speed_holds"] += 1

    def unfix_contended(self):
        """Two frames that ask for one egress in nearly the same cycle may go either way, so a
        bad frame's fast-path copy among them may have been queued instead and dropped. A frame
        that may be decided late meets the frames that start up to that many cycles later too."""
        by_egress = {}
        for copy in self.copies:
            by_egress.setdefault(copy.egress, []).append(copy)
        widest = NEAR_REQUEST + max(self.late.values(), default=0)
        for copies in by_egress.values():
            copies.sort(key=lambda copy: copy.sof_cycle)
            if not self.late:
                for first, second in zip(copies, copies[1:]):
                    if second.sof_cycle - first.sof_cycle < NEAR_REQUEST and \
                            first.frame_id != second.frame_id:
                        self.unfix_met(first)
                        self.unfix_met(second)
                continue
            for index, first in enumerate(copies):
                window = NEAR_REQUEST + self.late.get(first.frame_id, 0)
                for second in copies[index + 1:]:
                    if second.sof_cycle - first.sof_cycle >= widest:
                        break
                    if (second.sof_cycle - first.sof_cycle < window
                            and first.frame_id != second.frame_id):
                        self.unfix_met(first)
                        self.unfix_met(second)

    @staticmethod
    def unfix_met(copy):
        copy.fixed_cycle = None
        if copy.fast and copy.bad and copy.stomp:
            copy.must = False

    @staticmethod
    def late_decisions(scenario, log):
        """{frame: cycles} of the frames whose /S/ ends the frame before them, and of those whose
        /S/ comes in the cycle after such a /S/, with the lateness their ingress speed allows."""
        late = {}
        inside = set()
        before = {}
        for frame in scenario["frames"]:
            ident, port = frame["id"], frame["port"]
            speed = scenario["pcs"][str(port)]["speed"]
            previous = before.get(port)
            before[port] = frame
            if previous is None or ident not in log.rx or previous["id"] not in log.rx:
                continue
            if previous["code_error"] == START_INSIDE:
                inside.add(ident)
            elif previous["id"] not in inside or log.rx[ident][1] != log.rx[previous["id"]][1] + 1:
                continue
            late[ident] = LATE_AFTER_INSIDE[speed]
        return late

    def frame(self, log, ident, sof, lane):
        record = self.frames[ident]
        eof = log.rx_end.get(ident, sof)
        if self.ignored(record["port"], sof):
            self.results[ident] = {"ignored": True, "error": None, "copies": [], "cpu": None,
                                   "decision_stomps": 0, "speed_holds": 0}
            return
        if self.cut_by_stop(record["port"], sof, eof):
            record = dict(record, code_error=0)
        if record["code_error"] == START_INSIDE or record["code_error"] <= CONTROL_END:
            # A /S/ or another control character in place of /T/ is a code error at the frame's
            # last byte, or at its first when no byte came before it
            record = dict(record, code_error=max(len(record["data"]) // 2 - 1, 0))
        if ident in self.late:
            record = dict(record, late_decision=self.late[ident])
        window = [done for done, first, last in self.table_windows if first <= sof <= last]
        model = copying.deepcopy(self.switch) if window else None
        straddled = [(old, new) for done, old, new in self.forward_changes
                     if done - FORWARD_BEFORE <= sof <= done + FORWARD_AFTER]
        before_forward = copying.deepcopy(self.switch) if straddled else None
        try:
            result = self.switch.receive(record, sof, lane == 8, eof)
        except Ambiguous as reason:
            self.ambiguities.append(f"frame {ident}: {reason}")
            return
        self.results[ident] = result
        arguments = (record, sof, lane == 8, eof)
        if window and window[0] <= sof:
            before = self.command_before[window[0]]
            self.merge(ident, result, self.alternative(model, before, *arguments),
                       other_before=True)
        elif window:
            self.pending.append((window[0], ident, model, arguments, result))
        if straddled:
            self.forward_alternatives(result, before_forward, *straddled[0], arguments)
        ingress = record["port"]
        disturbed = self.near_block_reset(sof, eof) or self.near_port_reset(ingress, sof, eof)
        for copy in result["copies"]:
            self.departure_settings(copy)
            if (disturbed or self.near_port_reset(copy.egress, sof, eof)
                    or self.queued_at_stop(copy)):
                copy.must = False
                copy.cut_ok = True
                copy.fixed_cycle = None
            self.copies.append(copy)
        if result["cpu"] is not None:
            if disturbed or self.near_port_reset(self.num_ports, sof, eof):
                result["cpu"].must = False
            self.cpu_copies.append(result["cpu"])

    def inject(self, log, ident, accept):
        record = self.injects[ident]
        # A stop of the CPU port before the packet's last beat could have been taken drops the
        # packet, which counts in INJECT_DROPS; the beats arrive at most one a cycle
        beats = -(-len(record["beats"]) // 32)
        cut = [start for port, start, _ in self.stopped
               if port == self.num_ports and accept < start < accept + beats]
        if cut:
            self.inject_cut.append(ident)
            self.results[ident] = {"copies": [], "inject_cut": True}
            return
        result = self.switch.inject(record, accept)
        self.results[ident] = result
        for copy in result["copies"]:
            self.departure_settings(copy)
            end = accept + len(record["body"]) // 32 + RESET_SLACK
            # A stop of the CPU port drops a packet still being injected and the copies still
            # queued in its buffer
            if (self.near_block_reset(accept, end) or self.near_port_reset(copy.egress, accept, end)
                    or self.near_port_reset(self.num_ports, accept, end)):
                copy.must = False
                copy.cut_ok = True
            self.copies.append(copy)

    @staticmethod
    def forward_writes(log):
        """(response cycle, old value, new value) of every FORWARD_CTRL write."""
        changes = []
        value = reg.GLOBAL_RESET[reg.FORWARD_CTRL]
        for _, done, address, data, _ in log.writes:
            if address == reg.FORWARD_CTRL:
                new = data & reg.GLOBAL_MASK[reg.FORWARD_CTRL]
                changes.append((done, value, new))
                value = new
        return changes

    def forward_alternatives(self, result, before, old, new, arguments):
        """Every pairing of the old and new FORWARD_CTRL for a frame's early and final decisions
        may leave, so the copies of all four become optional. The stomps that the final
        decision adds depend on the pairing, so the frame's stomp count is left to the case."""
        for copy in result["copies"]:
            copy.must = False
            copy.fixed_cycle = None
        result["decision_stomps"] = None
        for early, final in ((old, old), (new, new), (old, new), (new, old)):
            model = copying.deepcopy(before)
            model.globals[reg.FORWARD_CTRL] = final
            plain = model.early_map

            def early_map(ingress, frame, decision, model=model, plain=plain, value=early):
                kept = model.globals[reg.FORWARD_CTRL]
                model.globals[reg.FORWARD_CTRL] = value
                try:
                    return plain(ingress, frame, decision)
                finally:
                    model.globals[reg.FORWARD_CTRL] = kept

            model.early_map = early_map
            other = model.receive(*arguments)
            for copy in other["copies"]:
                copy.tx_history = self.switch.tx_history[copy.egress]
                copy.must = False
                copy.fixed_cycle = None
                self.copies.append(copy)

    def departure_settings(self, copy):
        copy.device_history = self.switch.device_history

    def timebase(self, cycle):
        """Time base in force at a cycle, with its origin where the specification puts it."""
        return self.time.timebase(cycle)

    def touches_reset(self, ports, start, end):
        """True when a capture from start to end overlaps a reset of the block or of a port."""
        if any(begin - 4 <= end and start <= release + 4 for begin, release in self.block_windows):
            return True
        return any(window_port in ports and begin - 4 <= end and start <= finish + 4
                   for window_port, begin, finish in self.port_windows)

    def in_reset_window(self, port, cycle):
        if any(start - 4 <= cycle <= release + 4 for start, release in self.block_windows):
            return True
        return any(window_port == port and start - 4 <= cycle <= end + 4
                   for window_port, start, end in self.port_windows)
