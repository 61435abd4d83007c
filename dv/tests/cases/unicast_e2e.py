"""Unicast end to end to an idle egress at both speeds, in both lanes and at every size.

CI runs it on the 8-port build, and make test-long on the 32-port build."""

from common import (COUNTERS, SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source,
                    station)
from model import packets

SIZES = (64, 65, 127, 128, 256, 511, 1024, 1518, 9216)


def build(seed, ports=8):
    half = ports // 2
    pairs = ((0, 1, SPEED_25G), (half, half + 1, SPEED_10G))
    speeds = {port: SPEED_10G for port in range(half, ports)}
    stimulus, rng = new_case("unicast_e2e", ports, seed, speeds)
    configure(stimulus, mtu=9216)
    # One table entry for each speed's egress
    for ingress, egress, _ in pairs:
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    tag = 0
    for ingress, egress, speed in pairs:
        cycle = 20
        for size in SIZES:
            for vid in (None, 1):
                for lane in (0, 8):
                    data = packets.test_frame(station(egress), source(ingress), size, tag, vid=vid)
                    stimulus.frame(ingress, cycle, data, lane=lane)
                    tag += 1
                    cycle += frame_cycles(size, speed) + 60 + rng.randrange(8)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus


def build_long(seed):
    return build(seed, ports=32)
