"""Unicast frames after a flood of their DA keep order behind the flooded copy on a busy egress."""

from common import COUNTERS, configure, frame_cycles, new_case, source, station, unicast_entries
from model import packets
from model import registers as reg

GROUP = 0xE1060606
JUMBO = 9216


def phase(stimulus, rng, start, unknown, hold_five, tag):
    """Flood of an unknown DA, a group frame, then the DA installed for egress 5 and its flow."""
    for ingress, egress, size in ((7, 5, hold_five), (4, 6, JUMBO)):
        data = packets.test_frame(station(egress), source(ingress), size, tag)
        stimulus.frame(ingress, start, data)
        tag += 1

    # Flood with copies queued to busy egresses 5 and 6, then a group copy queued to 6
    data = packets.test_frame(unknown, source(0), 300, tag)
    stimulus.frame(0, start + 40, data, lane=rng.choice((0, 8)))
    tag += 1
    data = packets.multicast_frame(GROUP, source(0), 200, tag)
    stimulus.frame(0, start + 40 + frame_cycles(300, 1) + 30, data, lane=rng.choice((0, 8)))
    tag += 1

    # Staging write at a fixed cycle, so the insert falls between frames
    stimulus.write(reg.TBL_VID, 1, cycle=start + 300)
    stimulus.uc_insert(1, packets.mac_bytes(unknown), 5)
    cycle = start + 600
    for size in (64, 1000, 64):
        data = packets.test_frame(unknown, source(0), size, tag)
        stimulus.frame(0, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(size, 1) + 20
    return tag


def build(seed):
    stimulus, rng = new_case("diverted_order", 8, seed)
    configure(stimulus, per_port={4: {"mtu": JUMBO}, 7: {"mtu": JUMBO}})
    unicast_entries(stimulus, (5, 6))
    stimulus.mc_insert(1, GROUP, (1 << 3) | (1 << 6))
    stimulus.go()

    # Egress 5 busy while the flow's frames arrive
    tag = phase(stimulus, rng, 20, packets.mac(0x4242), JUMBO, 0)

    # Egress 5 free again while 6 still holds the flooded copy
    phase(stimulus, rng, 3000, packets.mac(0x4343), 1518, tag)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=7000)
    return stimulus
