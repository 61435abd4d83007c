"""DEVICE_ID rewritten every few dozen cycles while stored and fast-path trailers leave."""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets
from model import registers as reg

STORED_EGRESS = 6
FAST_EGRESS = 5
# Long frames at 25G line rate queue at a 10G egress, so their copies leave long after SOF,
# while 10G frames to an idle 10G egress leave on the fast path 12 to 16 cycles after SOF
BURST = 12
FAST_GAP = 290
LENGTH = 5200
WRITE_GAP = 37


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("device_id_departure", 8, seed, speeds)
    configure(stimulus, per_port={STORED_EGRESS: {"trailer": 1}, FAST_EGRESS: {"trailer": 2}})
    unicast_entries(stimulus, range(8))
    stimulus.go()

    cycle = 20
    for tag in range(BURST):
        data = packets.test_frame(station(STORED_EGRESS), source(0), 1518, tag)
        stimulus.frame(0, cycle, data)
        cycle += frame_cycles(1518, SPEED_25G)
    cycle = 20 + rng.randrange(10)
    tag = BURST
    while cycle < LENGTH:
        size = rng.choice((64, 300, 1000))
        data = packets.test_frame(station(FAST_EGRESS), source(4), size, tag)
        stimulus.frame(4, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += FAST_GAP + rng.randrange(40)

    value = 1
    for cycle in range(30, LENGTH, WRITE_GAP):
        stimulus.write(reg.DEVICE_ID, value, cycle=cycle + rng.randrange(5))
        value = value % 255 + 1
    stimulus.drain = 3000
    return stimulus
