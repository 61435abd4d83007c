"""Frames with several receive faults count once, code error first, then oversize, runt and FCS."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import ethernet as eth
from model import packets

MTU = 1518


def bad_fcs(data):
    raw = bytearray(eth.with_fcs(data))
    raw[-1] ^= 0xFF
    return bytes(raw)


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(4, ports)}
    stimulus, rng = new_case("fault_priority", ports, seed, speeds)
    configure(stimulus, mtu=MTU)
    for egress in (1, 5):
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    tag = 0
    cycle = 40
    for ingress, egress in ((0, 1), (4, 5)):
        speed = stimulus.pcs[ingress]["speed"]
        long_frame = packets.test_frame(station(egress), source(ingress), 2000, tag)
        short = eth.with_fcs(packets.test_frame(station(egress), source(ingress), 64, tag)[:40])
        medium = packets.test_frame(station(egress), source(ingress), 100, tag)
        faults = (
            (long_frame, True, 100),
            (long_frame, True, -1),
            (bad_fcs(long_frame), False, -1),
            (short, False, 20),
            (bad_fcs(short[:-4]), False, -1),
            (bad_fcs(medium), False, 30),
        )
        for data, add_fcs, code_error in faults:
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)), fcs=add_fcs,
                           code_error=code_error)
            tag += 1
            cycle += frame_cycles(len(data) + 4, speed) + 200
    stimulus.read_counters(range(ports), COUNTERS + ("drop_oversize",), cycle=cycle + 3000)
    return stimulus
