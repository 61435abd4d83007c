"""Stops of the egress, the current source and the next source at every phase of a handover."""

from stop_common import check_stops, new_stop_case, read_counters, send, stop_port

EGRESS = 5
CURRENT = 1
NEXT = 2
OTHER = 4
ROLES = (("egress", EGRESS), ("current", CURRENT), ("next", NEXT))
# Cycles after the episode's first SOF. Copy A from the current source is read from about 60
# and leaves the 10G egress until about 200, when copy F of the next source follows it, so the
# dense steps cover the read, the held grant and the release, and the sparse ones the wire.
OFFSETS = tuple(range(44, 124, 6)) + tuple(range(130, 260, 26))
# The long form steps through the same span more finely
DENSE_OFFSETS = tuple(range(44, 124, 2)) + tuple(range(130, 260, 13))
# A short stop ends before copy A has left, a long one after every copy of the episode has
STOP_LENGTHS = (16, 120)
PERIOD = 720


def episode(stimulus, start, role, port, offset, index):
    kind = ("soft", "disable")[index % 2]
    length = STOP_LENGTHS[(index // 2) % 2]
    send(stimulus, CURRENT, EGRESS, 512, start, lane=0)
    send(stimulus, NEXT, EGRESS, 256, start + 4, lane=8)
    send(stimulus, NEXT, EGRESS, 128, start + 40)
    send(stimulus, CURRENT, EGRESS, 128, start + 70)
    send(stimulus, EGRESS, OTHER, 256, start + 20)
    send(stimulus, OTHER, EGRESS, 64, start + 150)

    # Probes after the restart, to and from the stopped port
    stop = stop_port(stimulus, port, kind, start + offset, length, role, OTHER,
                     edge=index % 4 == 3)
    after = start + offset + length + 60
    stop["probes"] += [send(stimulus, CURRENT, EGRESS, 64, after),
                       send(stimulus, NEXT, EGRESS, 64, after + 30),
                       send(stimulus, EGRESS, OTHER, 64, after),
                       send(stimulus, NEXT, OTHER, 64, after + 60),
                       send(stimulus, CURRENT, OTHER, 64, after + 90)]


def build(seed, ports=8, offsets=OFFSETS):
    stimulus, rng = new_stop_case("stop_handover", seed)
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
