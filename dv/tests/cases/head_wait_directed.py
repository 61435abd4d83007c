"""One queue head against a stream of fast-path and normal grants at its own ingress."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets

import head_wait

INGRESS = 0
TARGET = 2
# Destination and size of ingress 0's repeating pattern
PATTERN = ((1, 64), (4, 1518), (3, 64), (5, 1518), (TARGET, 512))
# Feeders of the target, with the share of their line rate they offer
FEEDERS = ((1, 0.6), (6, 1.0), (7, 1.0))
LENGTH = 20000


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("head_wait_directed", 8, seed, speeds)
    configure(stimulus)
    for port in (1, 2, 3, 4, 5):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag = 0
    cycle = 20
    speed = stimulus.pcs[INGRESS]["speed"]
    while cycle < LENGTH:
        for egress, size in PATTERN:
            data = packets.test_frame(station(egress), source(INGRESS), size, tag)
            # Losses at admission are allowed here; the waits of the copies sent are checked
            stimulus.frame(INGRESS, cycle, data, lane=rng.choice((-1, 0, 8)), must=False)
            tag += 1
            cycle += frame_cycles(size, speed)

    for feeder, share in FEEDERS:
        speed = stimulus.pcs[feeder]["speed"]
        cycle = 20 + rng.randrange(100)
        while cycle < LENGTH:
            data = packets.test_frame(station(TARGET), source(feeder), 1518, tag)
            stimulus.frame(feeder, cycle, data, must=False)
            tag += 1
            cycle += int(frame_cycles(1518, speed) / share)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_admission",),
                           cycle=LENGTH + 40000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    measured = head_wait.check_bound(tally, matcher, scenario, 1518)
    heads = [wait for wait, _, copy in measured
             if (copy.ingress, copy.egress) == (INGRESS, TARGET)]
    sent = sum(1 for copy in expected.copies if (copy.ingress, copy.egress) == (INGRESS, TARGET))
    print(f"heads {INGRESS}->{TARGET}: {len(heads)} of {sent} sent, waits "
          f"{min(heads, default=0)}..{max(heads, default=0)} cycles")
    tally.check("head-wait", len(heads) >= sent // 2,
                f"only {len(heads)} of {sent} copies {INGRESS}->{TARGET} were sent")
