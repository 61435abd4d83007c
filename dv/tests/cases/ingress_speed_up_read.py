"""A 10G ingress committed to 25G while two of its stored 1,518-byte copies wait for busy egresses."""

from common import (COUNTERS, SPEED_10G, SPEED_25G, WIRE_EXTRA, configure, frame_cycles,
                    new_case, source, station, unicast_entries)
from model import packets
from model import registers as reg
from model import timebase as tb

SIZE = 1518
# Copies of ingress 0 to a 25G and a 10G egress, and the ports of the same
# speeds that hold those egresses on the fast path until ingress 0 runs at 25G.
# The sizes free both egresses at about the same cycle.
FAST_TARGET = 1
SLOW_TARGET = 2
HOLDS = ((4, FAST_TARGET, 9216), (3, SLOW_TARGET, 3650))
# Each burst frame goes to the next of these, so that it finds its egress idle
IDLE_EGRESSES = (6, 7, 4, 5)
BURST = 220


def build(seed):
    return build_commit(seed, "ingress_speed_up_read", None)


def build_commit(seed, name, commit_cycle):
    """Commits ingress 0 to 25G once its frames are in, or at commit_cycle."""
    speeds = {0: SPEED_10G, 3: SPEED_10G, SLOW_TARGET: SPEED_10G}
    stimulus, rng = new_case(name, 8, seed, speeds)
    configure(stimulus, mtu=SIZE, per_port={holder: {"mtu": 9216} for holder, _, _ in HOLDS})
    unicast_entries(stimulus, (FAST_TARGET, SLOW_TARGET) + IDLE_EGRESSES)
    stimulus.go()

    tag = 0
    for holder, target, size in HOLDS:
        data = packets.test_frame(station(target), source(holder), size, tag)
        stimulus.frame(holder, 10, data, lane=0)
        tag += 1

    # 10G to 25G copies are stored whole, with the prefill of a 10G ingress
    cycle = 30
    for target in (SLOW_TARGET, FAST_TARGET):
        data = packets.test_frame(station(target), source(0), SIZE, tag)
        stimulus.frame(0, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(SIZE, SPEED_10G) + 4

    # Ingress 0 idles, changes speed and commits
    cycle = max(cycle + 20, commit_cycle or 0)
    stimulus.write(reg.port_reg(0, reg.PORT_CFG), SPEED_25G | (1 << 1), cycle=cycle - 10)
    stimulus.change_speed(0, SPEED_25G, cycle)
    stimulus.commit()
    cycle += 40

    # 65-byte frames to idle egresses fill the bypass while both copies are read
    spacing = (65 + WIRE_EXTRA) / tb.bytes_per_cycle(SPEED_25G)
    start = float(cycle)
    for index in range(BURST):
        egress = IDLE_EGRESSES[index % len(IDLE_EGRESSES)]
        data = packets.test_frame(station(egress), source(0, 1), 65, tag)
        stimulus.frame(0, int(start + index * spacing), data, lane=0)
        tag += 1

    end = int(start + BURST * spacing) + 4000
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=end)
    return stimulus
