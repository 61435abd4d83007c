"""Two groups of one VID sharing their low 23 bits at 10G: early union, stomps off the final map."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source
from model import packets

GROUP_FIRST = 0xE1000042
GROUP_SECOND = 0xE2800042
MAPS = {GROUP_FIRST: (2, 3), GROUP_SECOND: (3, 5)}


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(ports)}
    stimulus, rng = new_case("aliased_groups_10g", ports, seed, speeds)
    configure(stimulus, trailer=1, ptp=1)
    for group, egresses in MAPS.items():
        stimulus.mc_insert(1, group, sum(1 << port for port in egresses))
    stimulus.go()

    tag = 0
    cycle = 40
    for ingress in (0, 6):
        for group in (GROUP_FIRST, GROUP_SECOND):
            for size in (64, 200, 1518):
                for lane in (0, 8):
                    data = packets.multicast_frame(group, source(ingress), size, tag)
                    stimulus.frame(ingress, cycle, data, lane=lane)
                    tag += 1
                    cycle += frame_cycles(size, SPEED_10G) + 300 + rng.randrange(4)
    stimulus.read_counters(range(ports), COUNTERS + ("decision_stomp",), cycle=cycle + 3000)
    return stimulus
