"""Queue heads of one ingress whose 10G egresses stay busy, beside its fast-path frames."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets

import head_wait

INGRESS = 0
# Busy egress and the ports that keep it busy, each at this share of the egress line rate
BUSY = {2: (6, 7), 3: (5,)}
LOAD = 0.9
IDLE = (1, 4)
HEAD_SIZE = 1518
PROBE_SPACING = 100
ROUND_CYCLES = 2000
LENGTH = 24000


def build(seed, ports=8):
    speeds = {egress: SPEED_10G for egress in BUSY}
    stimulus, rng = new_case("reserved_head_busy", ports, seed, speeds)
    configure(stimulus)
    unicast_entries(stimulus, tuple(BUSY) + IDLE)
    stimulus.go()

    tag = 0
    for egress, feeders in BUSY.items():
        period = frame_cycles(HEAD_SIZE, SPEED_10G) * len(feeders) / LOAD
        for position, feeder in enumerate(feeders):
            cycle = 20 + position * period / len(feeders)
            while cycle < LENGTH:
                data = packets.test_frame(station(egress), source(feeder), HEAD_SIZE, tag)
                stimulus.frame(feeder, int(cycle), data, lane=rng.choice((0, 8)))
                tag += 1
                cycle += period

    # Each round the ingress queues a head for each busy egress, then sends short frames to
    # idle egresses while those heads wait and are read. At most two of its streams read for
    # the heads, so the fast path always has a stream that no reservation can claim.
    heads = []
    probes = []
    for start in range(500, LENGTH, ROUND_CYCLES):
        cycle = start
        for egress in BUSY:
            data = packets.test_frame(station(egress), source(INGRESS), HEAD_SIZE, tag)
            heads.append(stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8))))
            tag += 1
            cycle += frame_cycles(HEAD_SIZE, 1) + 4
        index = 0
        while cycle < start + ROUND_CYCLES - PROBE_SPACING:
            egress = IDLE[index % len(IDLE)]
            data = packets.test_frame(station(egress), source(INGRESS), 64, tag)
            probes.append(stimulus.frame(INGRESS, cycle + rng.randrange(8), data,
                                         lane=rng.choice((0, 8))))
            tag += 1
            index += 1
            cycle += PROBE_SPACING
    stimulus.notes["heads"] = heads
    stimulus.notes["probes"] = probes
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_admission",),
                           cycle=LENGTH + 6000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Head waits within the bound in cycles, and the waits of this ingress's heads reported."""
    measured = head_wait.check_bound(tally, matcher, scenario, HEAD_SIZE)
    heads = set(scenario["notes"]["heads"])
    waits = [(wait, others, copy.frame_id) for wait, others, copy in measured
             if copy.frame_id in heads]
    tally.check("reserved-head", len(waits) == len(heads), f"{len(waits)} of {len(heads)} heads "
                "of the ingress left")
    if waits:
        wait, others, ident = max(waits)
        print(f"heads of ingress {INGRESS}: worst wait {wait} cycles (frame {ident}), "
              f"{others} frames of other ingresses on its egress meanwhile")
