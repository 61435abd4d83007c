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

# Eight byte times in 2^-16 ns, truncated: 6.4 ns at 10G, 2.56 ns at 25G
LANE8_OFFSET = {SPEED_10G: 419430, SPEED_25G: 167772}


def pattern_valid(cycle, speed, phase=0):
    count = PATTERN_VALID[speed]
    return ((cycle + phase) * count) % PATTERN_PERIOD < count


def first_strobe(cycle, speed, phase=0):
    while not pattern_valid(cycle, speed, phase):
        cycle += 1
    return cycle


def bytes_per_cycle(speed):
    return 16.0 * PATTERN_VALID[speed] / PATTERN_PERIOD


class TimeBase:
    """Time of day as a count of 2^-32 ns since an origin cycle.

    The origin is the cycle whose time of day is zero; the specification leaves
    it to the design, so the checker supplies it.
    """

    def __init__(self, origin, incr_ns=INCR_NS_RESET, incr_frac=INCR_FRAC_RESET):
        self.origin = origin
        self.increment = (incr_ns << 32) | incr_frac

    def raw(self, cycle):
        return (cycle - self.origin) * self.increment

    def stamp_units(self, cycle):
        """Time of day in 2^-16 ns."""
        return self.raw(cycle) >> 16

    def free_running(self, cycle):
        return (self.raw(cycle) >> 16) & FR_MASK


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
