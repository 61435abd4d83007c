"""25G permutation traffic on all 32 ports at full load, 64 to 1,518 bytes: no loss."""

from common import configure, new_case, source, station, unicast_entries
from model import packets

FRAMES_PER_PORT = 30


def build(seed, ports=32):
    stimulus, rng = new_case("permutation_full", ports, seed)
    configure(stimulus)
    ports = list(range(ports))
    unicast_entries(stimulus, ports)
    stimulus.go()

    targets = ports[:]
    while any(port == target for port, target in zip(ports, targets)):
        rng.shuffle(targets)
    stimulus.notes["permutation"] = targets
    tag = 0
    for ingress, egress in zip(ports, targets):
        for index in range(FRAMES_PER_PORT):
            size = rng.randint(64, 1518)
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            stimulus.frame(ingress, 20, data)
            tag += 1
    return stimulus
