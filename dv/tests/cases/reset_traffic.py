"""Port soft reset and block reset in mid-traffic, with an access right after each."""

from common import configure, frame_cycles, new_case, source, station, unicast_entries
from model import packets
from model import registers as reg

SOFT_PORT = 3


def traffic(stimulus, rng, start, end, tag):
    for ingress in range(stimulus.num_ports):
        egress = ingress ^ 1
        cycle = start + rng.randrange(20)
        while cycle < end:
            size = rng.choice((64, 128, 512, 1518))
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((-1, 0, 8)))
            tag += 1
            cycle += frame_cycles(size, 1) + rng.randrange(10, 120)
    return tag


def setup(stimulus):
    configure(stimulus)
    unicast_entries(stimulus, range(stimulus.num_ports))


def build(seed):
    stimulus, rng = new_case("reset_traffic", 8, seed)
    setup(stimulus)
    stimulus.go()
    tag = traffic(stimulus, rng, 20, 3600, 0)

    control = reg.port_reg(SOFT_PORT, reg.PORT_CTRL)
    stimulus.write(control, 0x3, cycle=1500)
    stimulus.write(control, 0x1, cycle=1900)
    stimulus.read(control)
    stimulus.read(reg.port_reg(SOFT_PORT, reg.PORT_STATUS), check=False)

    stimulus.block_reset(4000, length=20)
    stimulus.read(reg.VERSION, cycle=4020)
    stimulus.read(reg.port_reg(0, reg.PORT_CFG))
    stimulus.read(reg.FORWARD_CTRL)

    setup(stimulus)
    stimulus.go()
    traffic(stimulus, rng, 20, 3000, tag)
    return stimulus
