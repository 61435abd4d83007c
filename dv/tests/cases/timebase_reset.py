"""The time base across a block reset: stamps restart from zero and a held 1PPS level is no edge."""

from common import SPEED_10G, configure, new_case, source, station, unicast_entries
from model import packets
from model import registers as reg

RESET_AT = 4000
RESET_LENGTH = 20
RELEASE = RESET_AT + RESET_LENGTH


def setup(stimulus):
    per_port = {port: {"trailer": 1 + port % 2} for port in range(8)}
    configure(stimulus, ptp=1, per_port=per_port)
    stimulus.write(reg.FORWARD_CTRL, reg.GLOBAL_RESET[reg.FORWARD_CTRL] | (1 << 6))
    unicast_entries(stimulus, range(stimulus.num_ports))
    # PTP messages go to the 10G ports, whose correction is the one working today
    stimulus.mc_insert(1, 0xE0000181, 0b1111_0000)


def traffic(stimulus, rng, start, tag):
    cycle = start
    for ingress in range(8):
        egress = (ingress + 3) % 8
        if ingress % 2:
            data = packets.ptp_event_udp(source(ingress), tag, tag % 4, 0x800)
        else:
            data = packets.test_frame(station(egress), source(ingress), rng.choice((64, 700)), tag)
        stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += 150
    return tag


def snapshot(stimulus, cycle=0):
    stimulus.write(reg.TB_CTRL, 1, cycle=cycle)
    for address in (reg.TB_SEC_LO, reg.TB_SEC_HI, reg.TB_NS, reg.TB_FRAC):
        stimulus.read(address)


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("timebase_reset", 8, seed, speeds)
    setup(stimulus)
    stimulus.write(reg.TB_SEC_LO, 1234)
    stimulus.write(reg.TB_NS, 999_000_000)
    stimulus.write(reg.TB_CTRL, 2)
    stimulus.go()
    tag = traffic(stimulus, rng, 100, 0)
    snapshot(stimulus, 1500)

    # pps_in rises before the reset and stays high past its end, so no edge is captured
    stimulus.pps(1, cycle=RESET_AT - 10)
    stimulus.pps(0, cycle=RELEASE + 300)
    stimulus.block_reset(RESET_AT, length=RESET_LENGTH)

    # Right after the reset the time counts again from zero
    snapshot(stimulus, RELEASE)
    stimulus.read(reg.TB_PPS_CTRL)
    setup(stimulus)
    stimulus.go()
    tag = traffic(stimulus, rng, 100, tag)
    stimulus.pps(1, cycle=1500)
    stimulus.pps(0, cycle=1600)
    stimulus.read(reg.TB_PPS_CTRL, cycle=1700)
    for address in (reg.TB_PPS_SEC_LO, reg.TB_PPS_NS, reg.TB_PPS_FRAC):
        stimulus.read(address)
    snapshot(stimulus)
    return stimulus
