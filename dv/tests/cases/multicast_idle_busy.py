"""A group with busy ports and the ingress, then a group on idle egresses that must not wait."""

from common import COUNTERS, configure, frame_cycles, new_case, source, station
from model import packets

GROUP_WIDE = 0xE1070707
GROUP_IDLE = 0xE1080808


def build(seed):
    stimulus, rng = new_case("multicast_idle_busy", 8, seed)
    configure(stimulus)
    stimulus.mc_insert(1, GROUP_WIDE, sum(1 << port for port in (0, 1, 2, 3, 4, 5)))
    stimulus.mc_insert(1, GROUP_IDLE, (1 << 6) | (1 << 7))
    for port in (2, 4):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag = 0
    cycle = 20
    busy = 3 * frame_cycles(1518, 1)
    for round_index in range(8):
        # Ports 6 and 7 keep egresses 2 and 4 busy for the whole round
        for ingress, egress in ((6, 2), (7, 4)):
            for repeat in range(3):
                data = packets.test_frame(station(egress), source(ingress, repeat), 1518, tag)
                stimulus.frame(ingress, cycle + repeat * frame_cycles(1518, 1), data)
                tag += 1

        # Wide group: 1, 3 and 5 idle, 2 and 4 busy, 0 is the ingress
        start = cycle + 40
        size = rng.choice((64, 128, 700))
        data = packets.multicast_frame(GROUP_WIDE, source(0), size, tag)
        stimulus.frame(0, start, data, lane=rng.choice((0, 8)))
        tag += 1

        # Idle group right behind it, while copies of the wide group sit in the queue
        start += frame_cycles(size, 1) + rng.randrange(2, 12)
        size = rng.choice((64, 300))
        data = packets.multicast_frame(GROUP_IDLE, source(0), size, tag)
        stimulus.frame(0, start, data, lane=rng.choice((0, 8)))
        tag += 1

        # Wide group again, behind the queued copies on 2 and 4
        start += frame_cycles(size, 1) + 30
        data = packets.multicast_frame(GROUP_WIDE, source(0), 64, tag)
        stimulus.frame(0, start, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += busy + 500
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus
