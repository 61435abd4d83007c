"""A 10G egress committed to 25G at every offset around the launch of a fast-path copy to it."""

from common import (COUNTERS, SPEED_10G, SPEED_25G, configure, new_case, source, station,
                    unicast_entries)
from model import packets
from model import registers as reg

INGRESS = 0
EGRESS = 5
# Offsets of the COMMIT's issue from the frame's /S/, from well before the decision to
# after the launch cycle
OFFSETS = range(-8, 24, 2)
SIZES = (64, 1518)
SPACING = 1600
# The transmit model takes the new pattern this long after the COMMIT is issued, past the
# write cycle plus seven
PATTERN_DELAY = 14


def commit_speed(stimulus, speed, cycle):
    stimulus.write(reg.port_reg(EGRESS, reg.PORT_CFG), speed | (1 << 1), cycle=cycle - 12)
    stimulus.write(reg.COMMIT, 1, cycle=cycle)
    stimulus.change_speed(EGRESS, speed, cycle + PATTERN_DELAY)


def build(seed):
    speeds = {INGRESS: SPEED_10G, EGRESS: SPEED_10G}
    stimulus, rng = new_case("egress_speed_up_fast", 8, seed, speeds)
    configure(stimulus, mtu=1518)
    unicast_entries(stimulus, (EGRESS,))
    stimulus.go()

    tag = 0
    cycle = 200
    for size in SIZES:
        for offset in OFFSETS:
            data = packets.test_frame(station(EGRESS), source(INGRESS), size, tag)
            stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            commit_speed(stimulus, SPEED_25G, cycle + offset)
            # Back to 10G once the copy has left, with the egress idle
            commit_speed(stimulus, SPEED_10G, cycle + SPACING // 2)
            cycle += SPACING

    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("speed_hold",),
                           cycle=cycle + 400)
    return stimulus
