"""Replays a run's stimulus through the switch model in cycle order."""

import bisect

from . import registers as reg
from .learning import EVENT_FULL, EVENT_LEARNED, Ambiguous, decode_event
from .switch import NEAR_REQUEST, Switch
from .timekeeping import TimeKeeping

# Cycles a frame may still sit in the switch after its last byte arrived
RESET_SLACK = 400


class Expected:
    def __init__(self, scenario, log):
        self.num_ports = scenario["num_ports"]
        self.frames = {frame["id"]: frame for frame in scenario["frames"]}
        self.injects = {inject["id"]: inject for inject in scenario["injects"]}
        tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
        self.switch = Switch(self.num_ports, tx_phase)
        self.copies = []
        self.cpu_copies = []
        self.read_checks = []
        self.table_polls = []
        self.results = {}
        self.ambiguities = []
        # (cycle, status, static bit of the entry found) of each table command
        self.table_results = []
        self.releases = [release for _, release in log.resets]
        self.block_windows = [(start, release) for start, release in log.resets[1:]]
        self.port_windows = self.soft_reset_windows(log)
        self.time = TimeKeeping(log)
        self.switch.learning.outcomes = self.reported_outcomes(log)
        self.replay(scenario, log)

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

    def near_port_reset(self, port, sof, end):
        return any(window_port == port and sof <= finish + 40 and end + RESET_SLACK >= start
                   for window_port, start, finish in self.port_windows)

    def replay(self, scenario, log):
        events = []
        for start, release in log.resets[1:]:
            events.append((start, 0, "reset", None))
        for _, done, address, data, _ in log.writes:
            events.append((done, 1, "write", (address, data)))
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

        for cycle, _, kind, payload in events:
            if kind == "reset":
                self.switch.reset()
            elif kind == "write":
                try:
                    self.switch.write(*payload, cycle)
                except Ambiguous as reason:
                    self.ambiguities.append(f"write at cycle {cycle}: {reason}")
                    self.switch.table_result = None
                if payload[0] == reg.TBL_CMD:
                    self.table_results.append((cycle, self.switch.table_result,
                                               self.switch.table_entry))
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
                    self.read_checks.append((issue, address, data, response, value, mask,
                                             expected_response))
            elif kind == "frame":
                self.frame(log, *payload)
            elif kind == "inject":
                self.inject(log, *payload)
        self.unfix_contended()
        self.finish_events(log)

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

    def unfix_contended(self):
        """Two frames that ask for one egress in nearly the same cycle may go either way."""
        by_egress = {}
        for copy in self.copies:
            by_egress.setdefault(copy.egress, []).append(copy)
        for copies in by_egress.values():
            copies.sort(key=lambda copy: copy.sof_cycle)
            for first, second in zip(copies, copies[1:]):
                if second.sof_cycle - first.sof_cycle < NEAR_REQUEST and \
                        first.frame_id != second.frame_id:
                    first.fixed_cycle = None
                    second.fixed_cycle = None

    def frame(self, log, ident, sof, lane):
        record = self.frames[ident]
        eof = log.rx_end.get(ident, sof)
        try:
            result = self.switch.receive(record, sof, lane == 8, eof)
        except Ambiguous as reason:
            self.ambiguities.append(f"frame {ident}: {reason}")
            return
        self.results[ident] = result
        ingress = record["port"]
        disturbed = self.near_block_reset(sof, eof) or self.near_port_reset(ingress, sof, eof)
        for copy in result["copies"]:
            if disturbed or self.near_port_reset(copy.egress, sof, eof):
                copy.must = False
                copy.cut_ok = True
                copy.fixed_cycle = None
            self.copies.append(copy)
        if result["cpu"] is not None:
            if disturbed:
                result["cpu"].must = False
            self.cpu_copies.append(result["cpu"])

    def inject(self, log, ident, accept):
        record = self.injects[ident]
        result = self.switch.inject(record, accept)
        self.results[ident] = result
        for copy in result["copies"]:
            end = accept + len(record["body"]) // 32 + RESET_SLACK
            if self.near_block_reset(accept, end) or self.near_port_reset(copy.egress, accept, end):
                copy.must = False
                copy.cut_ok = True
            self.copies.append(copy)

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
