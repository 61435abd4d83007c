"""Multicast to a group whose ports are partly busy and include the ingress port."""

from common import configure, frame_cycles, new_case, source, station
from model import packets

GROUP_FAST = 0xE1010101
GROUP_SLOW = 0xE1020202


def build(seed):
    stimulus, rng = new_case("multicast_split", 8, seed)
    # Port 6 strobes out of phase with the rest, so its copies leave by its own pattern
    stimulus.set_speed(6, 1, rx_phase=3, tx_phase=5)
    configure(stimulus)
    group_map = sum(1 << port for port in (0, 1, 2, 3, 4, 5))
    stimulus.mc_insert(1, GROUP_FAST, group_map)
    stimulus.mc_insert(1, GROUP_SLOW, sum(1 << port for port in (1, 3, 5, 6)))
    for port in (2, 4):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag = 0
    cycle = 20
    for round_index in range(12):
        # Keep ports 2 and 4 busy with long unicast frames from ports 6 and 7
        for ingress, egress in ((6, 2), (7, 4)):
            for repeat in range(2):
                data = packets.test_frame(station(egress), source(ingress, repeat), 1518, tag)
                stimulus.frame(ingress, cycle + repeat * frame_cycles(1518, 1), data)
                tag += 1
        size = rng.choice((64, 128, 300, 1518))
        data = packets.multicast_frame(GROUP_FAST, source(0), size, tag)
        stimulus.frame(0, cycle + 40, data, lane=rng.choice((0, 8)))
        tag += 1
        # A second group with every port idle, later in the round
        data = packets.multicast_frame(GROUP_SLOW, source(2), rng.choice((64, 700)), tag)
        stimulus.frame(0, cycle + 2 * frame_cycles(1518, 1) + 200, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += 2 * frame_cycles(1518, 1) + 600
    return stimulus
