"""Multicast from a 10G ingress at full load to one 10G and one 25G egress."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source
from model import packets
from model import registers as reg

GROUP = 0xE1040404
EGRESS_10G = 1
EGRESS_25G = 4
BURSTS = 8
BURST_FRAMES = 6
LONG_BURST_FRAMES = 32
SIZES = (64, 65, 200, 512, 1024, 1518)
BURST_GAP = 1500


def build(seed):
    speeds = {port: SPEED_10G for port in range(0, 4)}
    stimulus, rng = new_case("multicast_10g_25g", 8, seed, speeds)
    configure(stimulus)
    stimulus.mc_insert(1, GROUP, (1 << EGRESS_10G) | (1 << EGRESS_25G))
    stimulus.go()

    # Bursts back to back at line rate. A buffered 10G copy may leave a whole frame time
    # after its end, so the gap lets the 10G egress drain and the next burst start idle
    tag = 0
    cycle = 20
    # Short bursts, then one long one that holds full load for about 4,000 cycles
    for count in (BURST_FRAMES,) * BURSTS + (LONG_BURST_FRAMES,):
        length = 0
        for index in range(count):
            size = rng.choice(SIZES)
            vid = rng.choice((None, 1))
            data = packets.multicast_frame(GROUP, source(0), size, tag, vid=vid)
            stimulus.frame(0, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            length += frame_cycles(size, SPEED_10G)
        cycle += length + BURST_GAP + rng.randrange(8)

    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    stimulus.poll(reg.counter_reg(0, "drop_admission"), 0xFFFFFFFF, 0, limit=1)
    return stimulus
