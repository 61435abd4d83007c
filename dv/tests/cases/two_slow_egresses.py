"""A 25G ingress at 60% load alternating 1,518-byte frames between two idle 10G egresses."""

from common import COUNTERS, SPEED_10G, WIRE_EXTRA, configure, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb

FRAMES = 48
SIZE = 1518
LOAD = 0.6
EGRESSES = (4, 5)


def build(seed):
    speeds = {port: SPEED_10G for port in EGRESSES}
    stimulus, rng = new_case("two_slow_egresses", 8, seed, speeds)
    configure(stimulus)
    for port in EGRESSES:
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    # Each egress takes 7.5 Gb/s, so both read streams overlap without backlog
    spacing = (SIZE + WIRE_EXTRA) / tb.bytes_per_cycle(tb.SPEED_25G) / LOAD
    cycle = 20.0
    for tag in range(FRAMES):
        egress = EGRESSES[tag % 2]
        data = packets.test_frame(station(egress), source(0), SIZE, tag)
        stimulus.frame(0, int(cycle), data, lane=rng.choice((0, 8)))
        cycle += spacing

    end = int(cycle) + 3000
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=end)
    stimulus.poll(reg.counter_reg(0, "drop_admission"), 0xFFFFFFFF, 0, limit=1)
    return stimulus
