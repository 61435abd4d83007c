"""An egress committed from 10G to 25G while a stream from a loaded 10G ingress chains copies to it."""

from common import (COUNTERS, SPEED_10G, SPEED_25G, WIRE_EXTRA, configure, frame_cycles,
                    new_case, source, station, unicast_entries)
from model import packets
from model import registers as reg
from model import timebase as tb

SIZE = 1518
CHAINED = 5
OTHERS = (6, 7)
# 10G ports that hold egresses 5 to 7 on the fast path while ingress 0 stores
# its copies, and the frame size that keeps them busy until then
HOLDERS = (1, 2, 3)
HOLD_SIZE = 9216
SMALL = 10
# Frames of ingress 0 to idle egresses that fill its bypass during the reads
IDLE_EGRESSES = (4, 1, 2, 3)
BURST = 150


def build(seed):
    return build_change(seed, "egress_speed_up_chain", SMALL, 60)


def build_change(seed, name, small, delay):
    """Commits egress 5 to 25G delay cycles after its holder's frame should end."""
    speeds = {port: SPEED_10G for port in (0,) + HOLDERS + (CHAINED,) + OTHERS}
    stimulus, rng = new_case(name, 8, seed, speeds)
    configure(stimulus, mtu=SIZE, per_port={holder: {"mtu": 9216} for holder in HOLDERS})
    unicast_entries(stimulus, (CHAINED,) + OTHERS + IDLE_EGRESSES)
    stimulus.go()

    tag = 0
    for holder, target in zip(HOLDERS, (CHAINED,) + OTHERS):
        data = packets.test_frame(station(target), source(holder), HOLD_SIZE, tag)
        stimulus.frame(holder, 10, data, lane=0)
        tag += 1
    free_cycle = 10 + frame_cycles(HOLD_SIZE, SPEED_10G)

    # Two long copies for each other egress, then short copies and one long
    # copy for the egress whose stream chains
    cycle = 30
    targets = OTHERS * 2 + (CHAINED,) * small + (CHAINED,)
    sizes = (SIZE,) * 4 + (64,) * small + (SIZE,)
    for target, size in zip(targets, sizes):
        data = packets.test_frame(station(target), source(0), size, tag)
        stimulus.frame(0, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(size, SPEED_10G) + 2

    # Egress 5 goes to 25G while its stream reads the short copies
    change = free_cycle + delay
    stimulus.write(reg.port_reg(CHAINED, reg.PORT_CFG), SPEED_25G | (1 << 1), cycle=change - 10)
    # The transmit model changes pattern no sooner than seven cycles after the COMMIT's
    # write cycle, which comes a few cycles after the PORT_CFG write
    stimulus.change_speed(CHAINED, SPEED_25G, change + 6)
    stimulus.commit()

    # 65-byte frames at 10G fill the bypass of ingress 0 during the reads
    spacing = (65 + WIRE_EXTRA) / tb.bytes_per_cycle(SPEED_10G)
    start = float(free_cycle)
    for index in range(BURST):
        egress = IDLE_EGRESSES[index % len(IDLE_EGRESSES)]
        data = packets.test_frame(station(egress), source(0, 1), 65, tag)
        stimulus.frame(0, int(start + index * spacing), data, lane=0)
        tag += 1

    end = int(start + BURST * spacing) + 4000
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=end)
    return stimulus
