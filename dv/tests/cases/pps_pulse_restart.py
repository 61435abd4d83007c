"""1PPS pulses restarted by a second that starts inside them, and a width written during a pulse.

A 300-cycle pulse is restarted 77 cycles in by a second that a step brings close, so pps_out
stays high through both. A 200-cycle pulse keeps its width although a width of 20 is written
three cycles after it rises. The pins are checked against the model's pulses, and light
traffic runs beside them. Before the pulse-width assertion followed the width of the cycle
before each start, this case failed only by that assertion.
"""

from common import configure, new_case, source, station, unicast_entries
from model import packets
from model import registers as reg

STEP = 2
SECONDS = 0x1234
# A step to 999,999,000 ns starts the next second 323 cycles after it acts, and a step
# to 999,999,950 ns 17 cycles after it acts; a step acts 8 cycles after its write.
NEAR_SECOND = 999_999_000
CLOSE_SECOND = 999_999_950
TO_NEAR = 8 + 323
TO_CLOSE = 8 + 17
RESTART_AFTER = 60
WIDE = 300
PLAIN = 200
NARROW = 20
NARROW_AFTER = 3
SLOT = 2000
FIRST_SLOT = 600


def pps_control(stimulus, cycle, enable, width):
    stimulus.write(reg.TB_PPS_CTRL, (width << 16) | enable, cycle=cycle)


def step(stimulus, cycle, seconds, nanoseconds):
    stimulus.write(reg.TB_SEC_LO, seconds & 0xFFFFFFFF, cycle=cycle - 60)
    stimulus.write(reg.TB_SEC_HI, seconds >> 32)
    stimulus.write(reg.TB_NS, nanoseconds)
    stimulus.write(reg.TB_CTRL, STEP, cycle=cycle)


def build(seed):
    stimulus, rng = new_case("pps_pulse_restart", 4, seed)
    configure(stimulus)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.go()

    # A second started inside a pulse starts a new pulse there
    at = FIRST_SLOT
    pps_control(stimulus, at - 300, 1, WIDE)
    step(stimulus, at, SECONDS, NEAR_SECOND)
    first_start = at + TO_NEAR
    step(stimulus, first_start + RESTART_AFTER - 8, SECONDS + 1, CLOSE_SECOND)

    # A second that starts shortly after a pulse has ended
    at += SLOT
    step(stimulus, at, SECONDS + 4, NEAR_SECOND)
    step(stimulus, at + TO_NEAR + WIDE - 8, SECONDS + 5, CLOSE_SECOND - 100)

    # The width in force before the start holds for the whole pulse
    at += SLOT
    pps_control(stimulus, at - 300, 1, PLAIN)
    step(stimulus, at, SECONDS + 8, NEAR_SECOND)
    pps_control(stimulus, at + TO_NEAR + NARROW_AFTER - 2, 1, NARROW)

    # The narrow width then holds for the next pulse, which a disable ends early
    at += SLOT
    step(stimulus, at, SECONDS + 12, NEAR_SECOND)
    at += SLOT
    pps_control(stimulus, at - 300, 1, WIDE)
    step(stimulus, at, SECONDS + 16, NEAR_SECOND)
    pps_control(stimulus, at + TO_NEAR + 100, 0, WIDE)
    stimulus.read(reg.TB_PPS_CTRL)

    tag = 0
    for ingress in range(stimulus.num_ports):
        cycle = 100 + rng.randrange(100)
        while cycle < at + SLOT:
            egress = rng.choice([port for port in range(stimulus.num_ports) if port != ingress])
            data = packets.test_frame(station(egress), source(ingress),
                                      rng.randrange(64, 600), tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            cycle += rng.randrange(200, 600)
    # Runs on past a fired assertion, so that the output checks still judge the whole run
    stimulus.notes["error_limit"] = 1000
    return stimulus
