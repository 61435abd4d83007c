"""Frames found bad after cut-through began leave stomped on every copy; good ones follow intact."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import ethernet as eth
from model import packets

GROUP = 0xE1000010


def corrupt(data, position):
    frame = bytearray(eth.with_fcs(data))
    frame[position] ^= 0x5A
    return bytes(frame)


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("bad_fcs_stomp", 8, seed, speeds)
    configure(stimulus)
    stimulus.uc_insert(1, packets.mac_bytes(station(1)), 1)
    stimulus.uc_insert(1, packets.mac_bytes(station(5)), 5)
    stimulus.mc_insert(1, GROUP, (1 << 1) | (1 << 2) | (1 << 3))
    stimulus.mc_insert(1, GROUP + 1, (1 << 5) | (1 << 6) | (1 << 7))
    stimulus.go()

    tag = 0
    plans = ((0, station(1), None), (0, None, GROUP), (4, station(5), None), (4, None, GROUP + 1))
    cycle = 20
    for ingress, destination, group in plans:
        speed = stimulus.pcs[ingress]["speed"]
        for size in (1518, 512, 64, 60, 1518):
            for kind in ("fcs", "good", "code", "good"):
                if group is None:
                    data = packets.test_frame(destination, source(ingress), max(size, 64), tag)
                else:
                    data = packets.multicast_frame(group, source(ingress), max(size, 64), tag)
                if size == 60 and kind != "good":
                    # Runt: cut the frame short and give it a valid FCS
                    raw = eth.with_fcs(data[:56])
                    stimulus.frame(ingress, cycle, raw, lane=rng.choice((0, 8)), fcs=False)
                elif kind == "fcs":
                    raw = corrupt(data, len(data) - 10)
                    stimulus.frame(ingress, cycle, raw, lane=rng.choice((0, 8)), fcs=False)
                elif kind == "code":
                    stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)),
                                   code_error=len(data) - 20)
                else:
                    stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
                tag += 1
                cycle += frame_cycles(size, speed) + 60
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus
