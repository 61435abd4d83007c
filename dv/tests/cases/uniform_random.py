"""Uniform random unicast of 64-byte frames at 90% load: at least 99% delivered.

CI runs it on the 8-port build, and make test-long on the 32-port build."""

from common import configure, new_case, source, station, unicast_entries
from model import packets

FRAMES_PER_PORT = 150
# 84 wire bytes a frame at 25G take 8.66 cycles, so 9.62 on average at 90% load
MEAN_SPACING = 84 / (16 * 20 / 33) / 0.9


def build(seed, ports=8):
    stimulus, rng = new_case("uniform_random", ports, seed)
    configure(stimulus)
    ports = list(range(ports))
    unicast_entries(stimulus, ports)
    stimulus.go()
    stimulus.notes["delivered_fraction"] = 0.99

    tag = 0
    for ingress in ports:
        cycle = 20.0
        for index in range(FRAMES_PER_PORT):
            egress = rng.choice([port for port in ports if port != ingress])
            data = packets.test_frame(station(egress), source(ingress), 64, tag)
            stimulus.frame(ingress, int(cycle), data, must=False)
            tag += 1
            cycle += rng.uniform(0.0, 2.0 * MEAN_SPACING)
    return stimulus


def build_long(seed):
    return build(seed, ports=32)
