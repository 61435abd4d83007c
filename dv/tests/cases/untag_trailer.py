"""Shortest frames through untagging egresses with the trailer on, in both trailer modes."""

from common import COUNTERS, configure, frame_cycles, new_case, source, station
from model import packets

VLAN_TAGGED = 30


def build(seed, ports=8):
    stimulus, rng = new_case("untag_trailer", ports, seed)
    per_port = {1: {"trailer": 1}, 2: {"trailer": 2}, 3: {"trailer": 1, "ptp": 1},
                4: {"trailer": 2, "ptp": 1}}
    configure(stimulus, per_port=per_port)
    everyone = (1 << (ports + 1)) - 1
    # Ports 1 to 4 untag VLAN 30, port 5 keeps its tag
    stimulus.vlan_write(VLAN_TAGGED, everyone, 0x1E)
    for vid in (1, VLAN_TAGGED):
        for egress in (1, 2, 3, 4, 5):
            stimulus.uc_insert(vid, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    tag = 0
    cycle = 40
    for egress in (1, 2, 3, 4, 5):
        for vid in (None, VLAN_TAGGED, 0):
            for lane in (0, 8):
                data = packets.test_frame(station(egress), source(0), 64, tag, vid=vid)
                stimulus.frame(0, cycle, data, lane=lane)
                tag += 1
                cycle += frame_cycles(64, 1) + 60 + rng.randrange(4)
    stimulus.read_counters(range(ports), COUNTERS, cycle=cycle + 3000)
    return stimulus
