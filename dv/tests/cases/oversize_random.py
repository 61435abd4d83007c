"""Random unicast and broadcast on four 25G ports with small MTUs, a third of the frames oversize.

Each port takes an MTU of 100 to 199 bytes and its own trailer and PTP settings, and one frame
in three runs 1 to 60 bytes past its port's MTU, so the receive MAC cuts it while the rest of
it still arrives and the next frame follows a cycle after the cut frame's end. The CPU stalls
for thousands of cycles at a time under a page limit of 58, so its copies keep most of each
buffer and a page freed by a cut frame is taken again by the next frame at once. Every copy,
counter and order is checked through the model. Before the transfer checker left bypass copies
out of a_record_free, and the buffer manager's checker numbered frames widely enough for a
copy that waits long for the CPU, this case failed only by a_record_free and a_order.
"""

from common import COUNTERS, configure, cpu_stalls, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets
from model import registers as reg

BROADCAST = "ff:ff:ff:ff:ff:ff"
LENGTH = 24000
LOAD = 0.5
# Copies to a stalled CPU hold most of each buffer, so that a page freed by a cut frame is
# taken again by the next frame of its port
CPU_LIMIT = 58


def build(seed=1):
    stimulus, rng = new_case("oversize_random", 4, seed)
    mtus = {port: rng.randrange(100, 200) for port in range(stimulus.num_ports)}
    per_port = {port: {"mtu": mtus[port], "trailer": rng.randrange(3), "ptp": rng.randrange(2)}
                for port in range(stimulus.num_ports)}
    configure(stimulus, per_port=per_port)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.write(reg.CPU_PAGE_LIMIT, CPU_LIMIT)
    stimulus.go()
    cpu_stalls(stimulus, rng, LENGTH, ((0, range(2000, 5000), 1), (100, range(200, 800), 1)))

    tag = 0
    for ingress in range(stimulus.num_ports):
        speed = stimulus.pcs[ingress]["speed"]
        cycle = 20 + rng.randrange(40)
        while cycle < LENGTH:
            if rng.randrange(3) == 0:
                size = mtus[ingress] + rng.randrange(1, 61)
            else:
                size = rng.randrange(64, mtus[ingress] + 1)
            if rng.random() < 0.3:
                da = BROADCAST
            else:
                da = station(rng.choice([port for port in range(stimulus.num_ports)
                                         if port != ingress]))
            data = packets.test_frame(da, source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)), cpu_must=False)
            tag += 1
            # Half the frames follow at the shortest gap, so that a frame often starts
            # right after the cut one's tail
            cycle += frame_cycles(size, speed)
            if rng.random() < 0.25:
                cycle += int(frame_cycles(size, speed) * (4 / LOAD - 4)) + rng.randrange(8)
    stimulus.read_counters(range(stimulus.num_ports + 1), COUNTERS + ("drop_oversize",),
                           cycle=LENGTH + 6000)
    # Runs on past a fired assertion, so that the output checks still judge the whole run
    stimulus.notes["error_limit"] = 1000
    return stimulus
