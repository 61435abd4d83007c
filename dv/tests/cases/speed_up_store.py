"""10G in to 25G out: the switch stores the frame before it leaves; bad frames never leave."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import ethernet as eth
from model import packets


def build(seed):
    speeds = {port: SPEED_10G for port in range(0, 4)}
    stimulus, rng = new_case("speed_up_store", 8, seed, speeds)
    configure(stimulus, mtu=9216)
    stimulus.uc_insert(1, packets.mac_bytes(station(4)), 4)
    stimulus.uc_insert(1, packets.mac_bytes(station(5)), 5)
    stimulus.go()

    tag = 0
    cycle = 20
    for size in (64, 65, 200, 1000, 1518, 9216, 64, 1518):
        for vid in (None, 1):
            for lane in (0, 8):
                data = packets.test_frame(station(4), source(0), size, tag, vid=vid)
                stimulus.frame(0, cycle, data, lane=lane)
                tag += 1
                # Port 1 sends to port 5 back to back at the same time
                data = packets.test_frame(station(5), source(1), size, tag, vid=vid)
                stimulus.frame(1, cycle, data)
                tag += 1
                cycle += frame_cycles(size, SPEED_10G) + 30
    for index in range(6):
        data = bytearray(eth.with_fcs(packets.test_frame(station(4), source(0), 700, tag)))
        if index % 2 == 0:
            data[100] ^= 1
        stimulus.frame(0, cycle, bytes(data), fcs=False)
        tag += 1
        cycle += frame_cycles(700, SPEED_10G) + 30
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus
