"""10G group traffic takes the early decision, 01:00:5E:00:00:xx included."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source
from model import packets

GROUP_INSTALLED = 0xEF000005
GROUP_LOCAL = 0xE000006B
GROUP_SHARED = 0xEF00006B


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(ports)}
    stimulus, rng = new_case("early_group_10g", ports, seed, speeds)
    configure(stimulus, trailer=1, ptp=1)
    stimulus.mc_insert(1, GROUP_INSTALLED, sum(1 << port for port in (2, 3, 5)))
    stimulus.go()

    tag = 0
    cycle = 40
    for ingress in (0, 6):
        for group in (GROUP_INSTALLED, GROUP_LOCAL, GROUP_SHARED):
            for size in (64, 200):
                for lane in (0, 8):
                    data = packets.multicast_frame(group, source(ingress), size, tag)
                    stimulus.frame(ingress, cycle, data, lane=lane)
                    tag += 1
                    cycle += frame_cycles(size, SPEED_10G) + 300 + rng.randrange(4)

        # An IGMP report to an installed group is stomped on the group's ports
        report = packets.igmp_report(source(ingress), GROUP_INSTALLED, tag)
        stimulus.frame(ingress, cycle, report)
        tag += 1
        cycle += frame_cycles(64, SPEED_10G) + 300
    stimulus.read_counters(range(ports), COUNTERS + ("decision_stomp",), cycle=cycle + 3000)
    return stimulus
