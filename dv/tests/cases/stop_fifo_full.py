"""Stops of the egress and of each source while the egress FIFO is full."""

from common import SPEED_25G, frame_cycles
from stop_common import check_stops, new_stop_case, read_counters, send, stop_port

EGRESS = 6
FIRST = 0
SECOND = 1
OTHER = 7
ROLES = (("egress", EGRESS), ("ingress", FIRST), ("next", SECOND))
# Back-to-back 1,518-byte frames at 25G to a 10G egress fill its FIFO by about cycle 1,450 of
# the burst, and it stays full while the burst lasts. A frame of a second source waits behind.
BURST = 10
OFFSETS = (1450, 1580, 1710, 1840)
# The long form steps through the same span more finely
DENSE_OFFSETS = tuple(range(1440, 1900, 40))
STOP_LENGTHS = (16, 120)
PERIOD = 4400


def episode(stimulus, start, role, port, offset, index):
    kind = ("soft", "disable")[index % 2]
    length = STOP_LENGTHS[(index // 2) % 2]
    cycle = start
    for _ in range(BURST):
        send(stimulus, FIRST, EGRESS, 1518, cycle)
        cycle += frame_cycles(1518, SPEED_25G)
    send(stimulus, SECOND, EGRESS, 256, start + 1400)
    send(stimulus, SECOND, EGRESS, 1024, start + 1500)
    send(stimulus, EGRESS, OTHER, 1518, start + 1300)

    stop = stop_port(stimulus, port, kind, start + offset, length, role, OTHER,
                     edge=index % 4 == 3)
    after = start + offset + length + 60
    stop["probes"] += [send(stimulus, FIRST, EGRESS, 64, after),
                       send(stimulus, SECOND, EGRESS, 64, after + 20),
                       send(stimulus, EGRESS, OTHER, 64, after),
                       send(stimulus, FIRST, OTHER, 64, after + 40)]


def build(seed, ports=8, offsets=OFFSETS):
    stimulus, rng = new_stop_case("stop_fifo_full", seed)
    start = 40
    index = 0
    for role, port in ROLES:
        for offset in offsets:
            episode(stimulus, start, role, port, offset, index)
            start += PERIOD
            index += 1
    read_counters(stimulus, start + 3000)
    stimulus.drain = 2000
    return stimulus


def build_long(seed):
    return build(seed, offsets=DENSE_OFFSETS)


def check(tally, expected, log, matcher, scenario):
    check_stops(tally, expected, log, matcher, scenario)
