"""Tagged frames to an untagging egress are padded back to 64 bytes; a tagging egress keeps them."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets

VLAN_KEEP = 20


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("untag_pad", 8, seed, speeds)
    configure(stimulus)
    everyone = (1 << 9) - 1
    stimulus.vlan_write(VLAN_KEEP, everyone, 0)
    for vid in (1, VLAN_KEEP):
        stimulus.uc_insert(vid, packets.mac_bytes(station(1)), 1)
        stimulus.uc_insert(vid, packets.mac_bytes(station(5)), 5)
    stimulus.go()

    tag = 0
    cycle = 20
    for ingress, egress in ((0, 1), (4, 5)):
        speed = stimulus.pcs[ingress]["speed"]
        for size in (64, 65, 66, 67, 68, 69, 100):
            for vid in (1, 0, VLAN_KEEP, None):
                for lane in (0, 8):
                    data = packets.test_frame(station(egress), source(ingress), size, tag, vid=vid)
                    stimulus.frame(ingress, cycle, data, lane=lane)
                    tag += 1
                    cycle += frame_cycles(size, speed) + 40 + rng.randrange(4)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus
