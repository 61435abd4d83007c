"""Several ingresses into one egress, no loss while buffers hold, order per ingress and class."""

from common import COUNTERS, configure, new_case, source, station
from model import packets

GROUP = 0xE1030303


def build(seed):
    stimulus, rng = new_case("congestion_order", 8, seed)
    configure(stimulus)
    for port in (3, 4):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.mc_insert(1, GROUP, (1 << 3) | (1 << 5))
    stimulus.go()

    tag = 0
    for ingress in (0, 1, 2):
        for index in range(16):
            choice = rng.random()
            if ingress == 0 and choice < 0.25:
                data = packets.test_frame(station(4), source(ingress), 512, tag)
            elif ingress == 1 and choice < 0.3:
                data = packets.multicast_frame(GROUP, source(ingress), 512, tag)
            else:
                data = packets.test_frame(station(3), source(ingress), 512, tag)
            # Back to back at line rate: every frame is due at once
            stimulus.frame(ingress, 20, data)
            tag += 1
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=6000)
    return stimulus
