"""Stops of the egress and of the ingress at every phase of a chained read of one queue."""

from common import SPEED_25G, frame_cycles
from stop_common import check_stops, new_stop_case, read_counters, send, stop_port

EGRESS = 7
INGRESS = 3
OTHER = 6
ROLES = (("egress", EGRESS), ("ingress", INGRESS))
# Sixteen 64-byte frames at 25G line rate to a 10G egress: the queue is read by one stream that
# chains each head as it becomes eligible, and a new grant takes over once the stream has read 64
# words. The copies leave about 22 cycles apart, so the stops cover the read and the wire, and
# the step of 13 cycles against a frame every 10 puts them at every phase of a frame.
BURST = 16
OFFSETS = tuple(range(6, 366, 13))
# The long form steps through the same span more finely
DENSE_OFFSETS = tuple(range(6, 366, 7))
STOP_LENGTHS = (16, 120)
PERIOD = 700


def episode(stimulus, start, role, port, offset, index):
    kind = ("soft", "disable")[index % 2]
    length = STOP_LENGTHS[(index // 2) % 2]
    cycle = start
    for position in range(BURST):
        send(stimulus, INGRESS, EGRESS, 64, cycle, lane=(0, 8)[position % 2])
        cycle += frame_cycles(64, SPEED_25G)
    send(stimulus, EGRESS, OTHER, 512, start + 30)

    stop = stop_port(stimulus, port, kind, start + offset, length, role, OTHER,
                     edge=index % 4 == 3)
    after = start + offset + length + 60
    stop["probes"] += [send(stimulus, INGRESS, EGRESS, 64, after),
                       send(stimulus, INGRESS, EGRESS, 64, after + 12),
                       send(stimulus, EGRESS, OTHER, 64, after),
                       send(stimulus, INGRESS, OTHER, 64, after + 40)]


def build(seed, ports=8, offsets=OFFSETS):
    stimulus, rng = new_stop_case("stop_chain", seed)
    start = 40
    index = 0
    for role, port in ROLES:
        for offset in offsets:
            episode(stimulus, start, role, port, offset, index)
            start += PERIOD
            index += 1
    read_counters(stimulus, start + 2000)
    stimulus.drain = 2000
    return stimulus


def build_long(seed):
    return build(seed, offsets=DENSE_OFFSETS)


def check(tally, expected, log, matcher, scenario):
    check_stops(tally, expected, log, matcher, scenario)
