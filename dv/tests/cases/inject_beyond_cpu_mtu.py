"""Injected frames far longer than the CPU port's PORT_MTU, to 10G and 25G egresses at once.

The inject header allows 60 to 9,212 bytes whatever the CPU port's MTU, and a copy read from the
buffer must never underrun. With the CPU port's PORT_MTU at 64, frames of 1,600 to 2,000 bytes,
the most that the 8 pages of this build hold, go to every port, two at 10G and two at 25G, so
that read streams of both speeds share the CPU port's buffer. Every copy must leave whole.
"""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

SLOW_PORTS = (0, 2)
LENGTHS = (1900, 2000, 1600)
REPEATS = 4
CPU_MTU = 64


def build(seed):
    speeds = {port: SPEED_10G for port in SLOW_PORTS}
    stimulus, rng = new_case("inject_beyond_cpu_mtu", 4, seed, speeds)
    configure(stimulus)
    stimulus.write(reg.port_reg(stimulus.num_ports, reg.PORT_MTU), CPU_MTU)
    stimulus.commit()
    stimulus.go()

    everyone = (1 << stimulus.num_ports) - 1
    tag = 0
    cycle = 100
    for _ in range(REPEATS):
        for length in LENGTHS:
            body = packets.test_frame(station(rng.randrange(stimulus.num_ports)),
                                      source(stimulus.num_ports), length + 4, tag)
            stimulus.inject(cycle, everyone, body)
            tag += 1
            # Long enough for the 10G copies to leave before the next frame
            cycle += frame_cycles(length, SPEED_10G) + 200
    stimulus.drain = 4000
    return stimulus
