"""Time of day, free-running time and the PCS valid patterns, cycle by cycle."""

NS_PER_SEC = 1_000_000_000
INCR_NS_RESET = 3
INCR_FRAC_RESET = 0x1A6031A6
FR_MASK = (1 << 48) - 1

PATTERN_PERIOD = 33
PATTERN_VALID = {0: 8, 1: 20}

SPEED_10G = 0
SPEED_25G = 1
L_LAUNCH = {SPEED_10G: 12, SPEED_25G: 15}
# The fast-path decision comes this many cycles after the receive valid that completes the
# lookup's words: the first valid after /S/ at 10G, the third at 25G
DECISION_VALID = {SPEED_10G: 1, SPEED_25G: 3}
DECISION_DELAY = 3

# Eight byte times in 2^-16 ns, truncated: 6.4 ns at 10G, 2.56 ns at 25G
LANE8_OFFSET = {SPEED_10G: 419430, SPEED_25G: 167772}


def pattern_valid(cycle, speed, phase=0):
    count = PATTERN_VALID[speed]
    return ((cycle + phase) * count) % PATTERN_PERIOD < count


def first_strobe(cycle, speed, phase=0):
    while not pattern_valid(cycle, speed, phase):
        cycle += 1
    return cycle


def strobe_after(cycle, count, speed, phase=0):
    """Cycle of the count-th strobe after the given cycle."""
    while count:
        cycle += 1
        count -= pattern_valid(cycle, speed, phase)
    return cycle


def bytes_per_cycle(speed):
    return 16.0 * PATTERN_VALID[speed] / PATTERN_PERIOD


# Exact cycles of the time base, counted from the register write's later handshake (w)
# or the block reset's release at the pins (r)
ORIGIN_AFTER_RELEASE = 2
UPDATE_DELAY = 8
SNAPSHOT_DELAY = 1
PPS_READ_DELAY = 3
PPS_ENABLE_DELAY = 2
PPS_CLEAR_DELAY = 2
ADJUST_LIMIT = NS_PER_SEC
SEC_MASK = (1 << 48) - 1
FRAC_ONE = 1 << 32
SECOND = NS_PER_SEC << 32


class Segment:
    """Time from cycle base on: raw counts of 2^-32 ns for the time of day and free-running time."""

    def __init__(self, base, tod, free, increment, quiet=False):
        self.base = base
        self.tod = tod
        self.free = free
        self.increment = increment
        # A step or a negative adjust never starts a second in its own cycle
        self.quiet = quiet


class TimeBase:
    """Time of day and free-running time of every cycle after one block reset.

    Both are zero in the cycle the logic leaves reset, and step, adjust and
    increment writes act on the time of the cycle UPDATE_DELAY after their write.
    """

    def __init__(self, origin, incr_ns=INCR_NS_RESET, incr_frac=INCR_FRAC_RESET):
        self.origin = origin
        self.segments = [Segment(origin, 0, 0, (incr_ns << 32) | incr_frac)]

    def segment(self, cycle):
        chosen = self.segments[0]
        for segment in self.segments:
            if segment.base > cycle:
                break
            chosen = segment
        return chosen

    def raw(self, cycle):
        """Time of day in 2^-32 ns."""
        segment = self.segment(cycle)
        return segment.tod + max(cycle - segment.base, 0) * segment.increment

    def raw_free(self, cycle):
        segment = self.segment(cycle)
        return segment.free + max(cycle - segment.base, 0) * segment.increment

    def stamp_units(self, cycle):
        """Time of day in 2^-16 ns."""
        return self.raw(cycle) >> 16

    def free_running(self, cycle):
        return (self.raw_free(cycle) >> 16) & FR_MASK

    def fields(self, cycle):
        """(seconds, nanoseconds, 32-bit fraction) of the time of day."""
        raw = self.raw(cycle)
        total_ns = raw >> 32
        return (total_ns // NS_PER_SEC) & SEC_MASK, total_ns % NS_PER_SEC, raw & (FRAC_ONE - 1)

    def add(self, segment):
        self.segments = [old for old in self.segments if old.base < segment.base] + [segment]

    def step(self, write_cycle, seconds, nanoseconds):
        if nanoseconds >= NS_PER_SEC:
            return
        cycle = write_cycle + UPDATE_DELAY
        self.add(Segment(cycle, (seconds * NS_PER_SEC + nanoseconds) << 32, self.raw_free(cycle),
                         self.segment(cycle).increment, quiet=True))

    def adjust(self, write_cycle, offset_ns):
        if abs(offset_ns) >= ADJUST_LIMIT:
            return
        cycle = write_cycle + UPDATE_DELAY
        self.add(Segment(cycle, self.raw(cycle) + (offset_ns << 32), self.raw_free(cycle),
                         self.segment(cycle).increment, quiet=offset_ns < 0))

    def set_increment(self, write_cycle, increment):
        # The old increment still makes the time of cycle w+7
        cycle = write_cycle + UPDATE_DELAY - 1
        self.add(Segment(cycle, self.raw(cycle), self.raw_free(cycle), increment))

    def second_starts(self, first, last):
        """Cycles in first..last whose seconds are one more than the cycle before's, by counting
        or by a positive adjust."""
        starts = []
        bounds = [segment.base for segment in self.segments[1:]] + [last + 1]
        for segment, bound in zip(self.segments, bounds):
            low = max(segment.base, first, self.origin + 1)
            high = min(bound - 1, last)
            if low > high:
                continue
            if low == segment.base:
                seconds = self.raw(low) // SECOND
                if not segment.quiet and seconds == self.raw(low - 1) // SECOND + 1:
                    starts.append(low)
                low += 1
            # Inside a segment the time grows by one increment a cycle
            second = self.raw(low - 1) // SECOND + 1
            while True:
                cycle = segment.base + -(-(second * SECOND - segment.tod) // segment.increment)
                if cycle > high:
                    break
                starts.append(max(cycle, low))
                second += 1
        return starts


def split_units(units):
    """2^-16 ns count to (seconds, nanoseconds, fraction)."""
    fraction = units & 0xFFFF
    total_ns = units >> 16
    return total_ns // NS_PER_SEC, total_ns % NS_PER_SEC, fraction


def port_stamp(timebase, cycle, lane8, speed, compensation):
    """SOF or departure stamp: time of the /S/ cycle, lane-8 offset and compensation."""
    offset = LANE8_OFFSET[speed] if lane8 else 0
    tod = timebase.stamp_units(cycle) + offset + compensation
    fr = (timebase.free_running(cycle) + offset + compensation) & FR_MASK
    return tod, fr
