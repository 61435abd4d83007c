"""Uniform random unicast of 64-byte frames at 90% load on 8 ports over a long run: at least
99% delivered."""

from common import configure, new_case, source, station, unicast_entries
from model import packets

import sustained

FRAMES_PER_PORT = 2500
TARGET = 0.99
# 84 wire bytes a frame at 25G take 8.66 cycles, so 9.62 on average at 90% load
MEAN_SPACING = 84 / (16 * 20 / 33) / 0.9


def build(seed):
    stimulus, rng = new_case("uniform_random_sustained", 8, seed)
    configure(stimulus)
    ports = list(range(8))
    unicast_entries(stimulus, ports)
    stimulus.go()

    tag = 0
    last = 0
    for ingress in ports:
        cycle = 20.0
        for index in range(FRAMES_PER_PORT):
            egress = rng.choice([port for port in ports if port != ingress])
            data = packets.test_frame(station(egress), source(ingress), 64, tag)
            stimulus.frame(ingress, int(cycle), data, must=False)
            tag += 1
            cycle += rng.uniform(0.0, 2.0 * MEAN_SPACING)
        last = max(last, int(cycle))
    stimulus.read_counters(ports, sustained.COUNTERS, cycle=last + 3000)
    stimulus.notes["max_cycles"] = last + 40_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The delivered share of all copies, and of each ingress, against the target."""
    sent = {}
    delivered = {}
    for copy in expected.copies:
        sent[copy.ingress] = sent.get(copy.ingress, 0) + 1
    for copy, frame in matcher.matched:
        if not frame.error:
            delivered[copy.ingress] = delivered.get(copy.ingress, 0) + 1
    total = sum(sent.values())
    whole = sum(delivered.values())
    offered = sum(1 for frame in scenario["frames"] if frame["id"] in log.rx)
    print(f"uniform random at 90% load: {whole} of {total} copies delivered "
          f"({100.0 * whole / max(total, 1):.3f}%), {offered} frames sent")
    read = sustained.counter_values(log)
    for ingress in sorted(sent):
        print(f"  ingress {ingress}: {delivered.get(ingress, 0)} of {sent[ingress]}, "
              f"{read.get((ingress, 'drop_admission'))} dropped at admission")
    tally.check("sustained-throughput", total == offered and total > 0,
                f"{total} expected copies for {offered} frames sent")
    tally.check("sustained-throughput", whole >= TARGET * total,
                f"{whole} of {total} delivered, below {TARGET:.0%}")
