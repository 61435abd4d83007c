"""Unicast through the 4-port build at both speeds and lanes, short enough for a gate-level run."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets

SIZES = (64, 65, 1518)


def build(seed, ports=4):
    half = ports // 2
    pairs = ((0, 1), (half, half + 1))
    speeds = {port: SPEED_10G for port in range(half, ports)}
    stimulus, rng = new_case("gate_unicast", ports, seed, speeds)
    configure(stimulus)
    for _, egress in pairs:
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    tag = 0
    for ingress, egress in pairs:
        speed = stimulus.pcs[ingress]["speed"]
        cycle = 20
        for size in SIZES:
            for vid in (None, 1):
                for lane in (0, 8):
                    data = packets.test_frame(station(egress), source(ingress), size, tag, vid=vid)
                    stimulus.frame(ingress, cycle, data, lane=lane)
                    tag += 1
                    cycle += frame_cycles(size, speed) + 40 + rng.randrange(8)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 2000)
    return stimulus
