"""A stream to an unknown DA on a busy egress; the DA is installed mid-stream, order must hold."""

from common import COUNTERS, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

JUMBO = 9216
VLAN_STREAM = 20
# Table entries change only between frames, with room around the write for the insert to finish
INSERT_CYCLE = 700
QUIET_BEFORE = 100
QUIET_AFTER = 300


def build(seed):
    stimulus, rng = new_case("learn_flood_order", 8, seed)
    configure(stimulus, per_port={6: {"mtu": JUMBO}})
    stimulus.uc_insert(1, packets.mac_bytes(station(3)), 3)
    # A small VLAN keeps the two floods off each other's idle egresses
    stimulus.vlan_write(VLAN_STREAM, (1 << 0) | (1 << 1) | (1 << 3), 0)
    stimulus.go()
    unknown = packets.mac(0x5151)

    # Port 6 holds egress 3 with back-to-back jumbo frames
    tag = 0
    for repeat in range(2):
        data = packets.test_frame(station(3), source(6, repeat), JUMBO, tag)
        stimulus.frame(6, 20 + repeat * frame_cycles(JUMBO, 1), data)
        tag += 1

    # Ports 0 and 1 stream to the unknown DA, unicast and flooded frames interleaved by time
    for ingress in (0, 1):
        cycle = 40 + ingress * 7
        while cycle < 1800:
            if INSERT_CYCLE - QUIET_BEFORE < cycle < INSERT_CYCLE + QUIET_AFTER:
                cycle = INSERT_CYCLE + QUIET_AFTER
            size = rng.choice((64, 100, 256, 600))
            data = packets.test_frame(unknown, source(ingress), size, tag, vid=VLAN_STREAM)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            cycle += frame_cycles(size, 1) + rng.randrange(10, 60)

    stimulus.write(reg.TBL_VID, VLAN_STREAM, cycle=INSERT_CYCLE)
    stimulus.uc_insert(VLAN_STREAM, packets.mac_bytes(unknown), 3)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=6000)
    return stimulus
