"""A commit after a stored copy has begun to leave the buffer but before its /S/ leaves."""

import struct

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg
from tx_commit_sweep import APPLIES_AFTER, commit_writes

INGRESS = 6
EGRESS = 2
SIZE = 4000
# Commit, in cycles after the frame's last byte is expected at the ingress. The copy leaves
# about 264 cycles after that, so the last four straddle the cycle after which a COMMIT no
# longer applies to it.
OFFSETS = (-200, -40, 0, 10, 20, 40, 80, 160, 252, 256, 258, 262)
SETUP_COMMITS = 1
# Each frame carries its number after the Ethernet header
TAG_AT = 14


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("tx_commit_stored", 8, seed, speeds)
    configure(stimulus, mtu=9216)
    stimulus.uc_insert(1, packets.mac_bytes(station(EGRESS)), EGRESS)
    stimulus.go()

    cycle = 20
    trailer = 0
    length = frame_cycles(SIZE, SPEED_10G)
    for tag, offset in enumerate(OFFSETS):
        data = packets.test_frame(station(EGRESS), source(INGRESS), SIZE, tag)
        stimulus.frame(INGRESS, cycle, data, lane=0)
        trailer = 1 - trailer
        stimulus.write(reg.port_reg(EGRESS, reg.PORT_CFG), 1 | (1 << 1) | (trailer << 2),
                       cycle=cycle + length + offset - 6)
        stimulus.commit()
        cycle += 2 * length + 400
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Some COMMITs came after their frame had ended at the ingress, so that the copy could
    already be read from the buffer, and still early enough that the rule applies them to the
    copy, and some came too late for that."""
    written = commit_writes(tally, log)[SETUP_COMMITS:]
    departures = {}
    for frame in log.tx:
        if frame.port == EGRESS and not frame.broken and len(frame.data) >= TAG_AT + 4:
            departures.setdefault(struct.unpack_from(">I", frame.data, TAG_AT)[0], frame.cycle)
    placed = []
    for tag, write in enumerate(written):
        end = log.rx_end.get(tag)
        departure = departures.get(tag)
        if write is None or end is None or departure is None:
            continue
        placed.append((write - end, departure - write))
    print(f"COMMIT write cycle less frame end, and /S/ strobe less write cycle: {placed}")
    inside = [pair for pair in placed if pair[0] > 0 and pair[1] >= APPLIES_AFTER]
    late = [pair for pair in placed if pair[1] < APPLIES_AFTER]
    tally.check("commit-reached", len(inside) >= 2 and late, f"{len(inside)} COMMITs fell "
                "between the frame's end at its ingress and the last cycle that applies to its "
                f"copy, and {len(late)} after it")
