"""Copies to the CPU at a page limit of 1 to 4 while the CPU stalls, beside broadcast traffic.

Four 25G ports at about half load send unicast frames and broadcasts in VLAN 1, of which the
CPU is a member, with MTUs of 128 to 327 bytes. The CPU holds m_axis_tready low for up to 2,000
cycles now and then, or takes one beat in 16, so its copies queue up to the limit and the rest
are dropped. A copy at the head of a CPU queue then waits while more than 128 frames of its
ingress arrive. Every copy, the CPU stream's order per ingress and the limit counters are
checked through the model. While the buffer manager's checker numbered frames in 8 bits, it
took such a copy for one out of order, and this case failed only by its a_order.
"""

from common import COUNTERS, configure, cpu_stalls, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets
from model import registers as reg

BROADCAST = "ff:ff:ff:ff:ff:ff"
LENGTH = 40000
# Share of each ingress's line rate; with a third of the frames flooded, the line egresses
# run at about half load
LOAD = 0.45
BROADCAST_SHARE = 0.15
CPU_COUNTERS = COUNTERS + ("drop_cpu_limit", "drop_admission")


def build(seed=1):
    stimulus, rng = new_case("cpu_limit_order", 4, seed)
    mtus = {port: rng.randrange(128, 328) for port in range(stimulus.num_ports)}
    configure(stimulus, per_port={port: {"mtu": mtu} for port, mtu in mtus.items()})
    stimulus.write(reg.CPU_PAGE_LIMIT, rng.randrange(1, 5))
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.go()

    # The CPU stalls for up to 2,000 cycles between spells in which it takes a beat in 16,
    # and now and then takes every beat for a while
    cpu_stalls(stimulus, rng, LENGTH, ((0, range(1000, 2001), 1), (6, range(1000, 4000), 1),
                                       (100, range(300, 1500), 0.3)))

    tag = 0
    for ingress in range(stimulus.num_ports):
        speed = stimulus.pcs[ingress]["speed"]
        cycle = 20 + rng.randrange(40)
        while cycle < LENGTH:
            # Long broadcasts, whose copies keep the CPU busy, among short unicast frames,
            # so that many frames arrive while a copy waits for the CPU
            if rng.random() < BROADCAST_SHARE:
                da = BROADCAST
                size = rng.randrange(mtus[ingress] - 60, mtus[ingress] + 1)
            else:
                da = station(rng.choice([port for port in range(stimulus.num_ports)
                                         if port != ingress]))
                size = rng.randrange(64, 81)
            data = packets.test_frame(da, source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)), cpu_must=False)
            tag += 1
            cycle += int(frame_cycles(size, speed) / LOAD) + rng.randrange(8)
    stimulus.notes["cpu_drained_before_counters"] = True
    stimulus.read_counters(range(stimulus.num_ports + 1), CPU_COUNTERS, cycle=LENGTH + 8000)
    stimulus.notes["max_cycles"] = LENGTH + 40000
    # Runs on past a fired assertion, so that the output checks still judge the whole run
    stimulus.notes["error_limit"] = 1000
    return stimulus
