"""Random unicast at 2.2 times what the loaded egresses can send, with every head's wait bounded."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import timebase as tb

import head_wait

HOT = (0, 1, 2)
SIZES = (64, 128, 256, 512, 1024, 1518)
LENGTH = 20000
OVERLOAD = 2.2


def build(seed, ports=8):
    speeds = {ports - 2: SPEED_10G, ports - 1: SPEED_10G}
    stimulus, rng = new_case("overload_random", ports, seed, speeds)
    configure(stimulus)
    for port in HOT:
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    # Every ingress sends to the loaded ports at a share of its line rate that makes 2.2x
    offered = sum(tb.bytes_per_cycle(stimulus.pcs[port]["speed"])
                  for port in range(stimulus.num_ports))
    capacity = sum(tb.bytes_per_cycle(stimulus.pcs[port]["speed"]) for port in HOT)
    share = OVERLOAD * capacity / offered
    tag = 0
    for ingress in range(stimulus.num_ports):
        speed = stimulus.pcs[ingress]["speed"]
        cycle = 20 + rng.randrange(40)
        while cycle < LENGTH:
            size = rng.choice(SIZES)
            egress = rng.choice([port for port in HOT if port != ingress])
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((-1, 0, 8)), must=False)
            tag += 1
            cycle += int(frame_cycles(size, speed) / share) + 1
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_admission",),
                           cycle=LENGTH + 40000)
    stimulus.notes["overload"] = OVERLOAD
    return stimulus


def check(tally, expected, log, matcher, scenario):
    head_wait.check_bound(tally, matcher, scenario, max(SIZES))
    sent = {port: 0.0 for port in HOT}
    for _, frame in matcher.matched:
        sent[frame.port] += len(frame.data) + 20
    print("bytes sent per loaded egress: " + ", ".join(f"{port}: {int(count)}"
                                                       for port, count in sent.items()))
