"""25G permutation traffic on every port at full load, 64 to 1,518 bytes: no loss.

CI runs it on the 8-port build, and make test-long on the 32-port build."""

from common import configure, new_case, source, station, unicast_entries
from model import packets

FRAMES_PER_PORT = 30


def build(seed, ports=8):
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


def build_long(seed):
    return build(seed, ports=32)
