"""Time-base registers, 1PPS capture and 1PPS output of a run, from its register writes."""

from . import registers as reg
from . import timebase as tb

PPS_ENABLE = 1 << 0
PPS_VALID = 1 << 1
SNAPSHOT = 1 << 0
STEP = 1 << 1
ADJUST = 1 << 2


def signed32(value):
    return value - (1 << 32) if value & (1 << 31) else value


class Epoch:
    """Time base and its registers from one block reset to the next."""

    def __init__(self, start, release):
        self.start = start
        self.release = release
        self.origin = release + tb.ORIGIN_AFTER_RELEASE
        self.timebase = tb.TimeBase(self.origin)
        self.registers = {address: reg.GLOBAL_RESET.get(address, 0)
                          for address in (reg.TB_SEC_LO, reg.TB_SEC_HI, reg.TB_NS,
                                          reg.TB_ADJUST_NS, reg.TB_INCR_NS, reg.TB_INCR_FRAC,
                                          reg.TB_PPS_CTRL)}
        self.snapshots = []
        self.captures = []
        self.valid_changes = []
        # (cycle from which the value holds, TB_PPS_CTRL enable and width bits)
        self.pps_control = [(self.origin, 0)]

    def write(self, cycle, address, data):
        if address == reg.TB_CTRL:
            if data & SNAPSHOT:
                self.snapshots.append((cycle, self.timebase.fields(cycle + tb.SNAPSHOT_DELAY)))
            if data & STEP:
                seconds = self.registers[reg.TB_SEC_LO] | (self.registers[reg.TB_SEC_HI] << 32)
                self.timebase.step(cycle, seconds, self.registers[reg.TB_NS])
            elif data & ADJUST:
                self.timebase.adjust(cycle, signed32(self.registers[reg.TB_ADJUST_NS]))
        elif address in (reg.TB_INCR_NS, reg.TB_INCR_FRAC):
            self.registers[address] = data & reg.GLOBAL_MASK[address]
            increment = (self.registers[reg.TB_INCR_NS] << 32) | self.registers[reg.TB_INCR_FRAC]
            self.timebase.set_increment(cycle, increment)
        elif address == reg.TB_PPS_CTRL:
            self.pps_control.append((cycle + tb.PPS_ENABLE_DELAY, data & 0xFFFF0001))
            if data & PPS_VALID:
                self.valid_changes.append((cycle + tb.PPS_CLEAR_DELAY, 0))
        elif address in self.registers:
            mask = {reg.TB_SEC_HI: 0xFFFF}.get(address, 0xFFFFFFFF)
            self.registers[address] = data & mask

    def pps_edge(self, cycle):
        self.captures.append((cycle, self.timebase.fields(cycle)))
        # Capture wins over a clear that lands in the same cycle
        self.valid_changes.append((cycle + tb.PPS_READ_DELAY + 1, 1))

    def control(self, cycle):
        value = 0
        for start, bits in self.pps_control:
            if start <= cycle:
                value = bits
        return value

    def capture_valid(self, cycle):
        # A capture and a clear in the same cycle: the capture wins
        value = 0
        for start, bit in sorted(self.valid_changes):
            if start <= cycle:
                value = bit
        return value

    def read(self, address, taken):
        """Expected (value, mask) of a time-base read whose address was taken in cycle taken."""
        if address in (reg.TB_SEC_LO, reg.TB_SEC_HI, reg.TB_NS, reg.TB_FRAC):
            earlier = [fields for cycle, fields in self.snapshots if cycle < taken]
            if not earlier:
                return None
            seconds, nanoseconds, fraction = earlier[-1]
        elif address in (reg.TB_PPS_SEC_LO, reg.TB_PPS_SEC_HI, reg.TB_PPS_NS, reg.TB_PPS_FRAC):
            earlier = [fields for cycle, fields in self.captures
                       if cycle + tb.PPS_READ_DELAY <= taken]
            if not earlier:
                return None
            seconds, nanoseconds, fraction = earlier[-1]
        elif address == reg.TB_PPS_CTRL:
            value = self.control(taken + 1) | (self.capture_valid(taken + 1) << 1)
            return value, 0xFFFF0003
        else:
            return None
        value = {
            reg.TB_SEC_LO: seconds & 0xFFFFFFFF, reg.TB_PPS_SEC_LO: seconds & 0xFFFFFFFF,
            reg.TB_SEC_HI: seconds >> 32, reg.TB_PPS_SEC_HI: seconds >> 32,
            reg.TB_NS: nanoseconds, reg.TB_PPS_NS: nanoseconds,
            reg.TB_FRAC: fraction, reg.TB_PPS_FRAC: fraction,
        }[address]
        return value, 0xFFFFFFFF

    def pps_pulses(self, last):
        """Cycles (first, last) in which pps_out is high, up to cycle last."""
        pulses = []
        starts = self.timebase.second_starts(self.origin + 1, last)
        for index, start in enumerate(starts):
            control = self.control(start - 1)
            if not control & PPS_ENABLE:
                continue
            width = max(1, control >> 16)
            end = start + width - 1
            if index + 1 < len(starts):
                end = min(end, starts[index + 1] - 1)
            # A disable ends the pulse from the cycle after it takes hold
            for change, bits in self.pps_control:
                if start <= change <= end and not bits & PPS_ENABLE:
                    end = min(end, change)
            end = min(end, last)
            # A pulse restarted by a second that starts inside it is one high level at the pin
            if pulses and pulses[-1][1] + 1 == start:
                pulses[-1] = (pulses[-1][0], end)
            else:
                pulses.append((start, end))
        return pulses


class TimeKeeping:
    def __init__(self, log):
        self.epochs = [Epoch(start, release) for start, release in log.resets]
        self.missing = []
        for index, (_, _, address, data, response) in enumerate(log.writes):
            if not reg.TB_CTRL <= address <= reg.TB_PPS_FRAC or response != reg.RESP_OKAY:
                continue
            taken = log.write_taken[index] if index < len(log.write_taken) else None
            if taken is None:
                self.missing.append(address)
                continue
            self.epoch(taken).write(taken, address, data)
        level = 0
        for cycle, value in log.pps_in:
            epoch = self.epoch(cycle)
            if value and not level and cycle - 1 >= epoch.origin:
                epoch.pps_edge(cycle)
            level = value
        self.pps_used = bool(log.pps_in) or any(
            address == reg.TB_PPS_CTRL for _, _, address, _, _ in log.writes)

    def epoch(self, cycle):
        chosen = self.epochs[0]
        for epoch in self.epochs:
            if epoch.release <= cycle:
                chosen = epoch
        return chosen

    def timebase(self, cycle):
        return self.epoch(cycle).timebase

    def read(self, address, taken):
        return self.epoch(taken).read(address, taken)

    def pps_pulses(self, last):
        pulses = []
        for index, epoch in enumerate(self.epochs):
            end = last
            if index + 1 < len(self.epochs):
                end = min(end, self.epochs[index + 1].start - 1)
            pulses += epoch.pps_pulses(end)
        return pulses
