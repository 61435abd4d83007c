"""A commit after a stored copy has begun to leave the buffer but before its /S/ leaves."""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

INGRESS = 6
EGRESS = 2
SIZE = 4000
# Commit, in cycles after the frame's last byte is expected at the ingress
OFFSETS = (-200, -40, 0, 10, 20, 40, 80, 160)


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
