"""A stored 9,216-byte frame read from the buffer while bypass frames of its ingress cut through."""

from common import COUNTERS, configure, frame_cycles, new_case, source, station, unicast_entries
from model import packets

JUMBO = 9216
# First bypass frame, well into the read, once enough pages are free to admit a jumbo again
BYPASS_START = 1400


def build(seed):
    stimulus, rng = new_case("bypass_during_read", 8, seed)
    configure(stimulus, mtu=JUMBO)
    unicast_entries(stimulus, (1, 2))
    stimulus.go()

    # Port 3 takes egress 1, so the jumbo from port 0 is stored whole before its read
    tag = 0
    data = packets.test_frame(station(1), source(3), JUMBO, tag)
    stimulus.frame(3, 20, data, lane=0)
    tag += 1
    data = packets.test_frame(station(1), source(0), JUMBO, tag)
    stimulus.frame(0, 30, data, lane=rng.choice((0, 8)))
    tag += 1

    # Egress 2 is idle for the whole read of the jumbo
    cycle = BYPASS_START
    for size in (64, 1518, 64, 200, JUMBO, 64):
        data = packets.test_frame(station(2), source(0), size, tag)
        stimulus.frame(0, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(size, 1) + 40 + rng.randrange(4)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus
