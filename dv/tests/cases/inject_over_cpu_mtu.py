"""Frames injected longer than the CPU port's MTU, to 10G and 25G egresses at once.

The inject header's length is 60 to 9,212 bytes whatever the CPU port's PORT_MTU, and frames
from the CPU are stored whole before they are sent. With the CPU port's MTU at 64, frames of
1,900 bytes and more are injected to all four ports, two at 10G and two at 25G. Every copy must
leave whole, since a buffered copy never underruns its egress. A frame that needs more pages
than a buffer holds (the 4,000-byte one in the 8-page build) is dropped at its header and
counted once in INJECT_DROPS.
"""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, counter_values, new_case, station
from model import packets
from model import registers as reg

CPU_MTU = 64
SIZES = (1900, 1900, 4000, 1519)
PERIOD = 2600


def build(seed, ports=4, name="inject_over_cpu_mtu", cpu_mtu=CPU_MTU, sizes=SIZES,
          period=PERIOD):
    speeds = {port: (SPEED_10G, SPEED_25G)[port % 2] for port in range(ports)}
    stimulus, rng = new_case(name, ports, seed, speeds)
    # Runs on past a bound checker's report, so that every copy is seen
    stimulus.notes["error_limit"] = 1000
    configure(stimulus)
    if cpu_mtu is not None:
        stimulus.write(reg.port_reg(ports, reg.PORT_MTU), cpu_mtu)
        stimulus.commit()
    stimulus.go()

    everyone = (1 << ports) - 1
    cycle = 100
    for index, size in enumerate(sizes):
        # The header's length excludes the FCS that the switch appends
        body = packets.test_frame(station(index % ports), packets.mac(0x77), size, 0x5000 + index)
        stimulus.inject(cycle, everyone, body[:size - 4])
        cycle += period + rng.randrange(33)
    stimulus.read_counters(range(ports + 1), COUNTERS + ("drop_admission",), cycle=cycle + 500)
    stimulus.read(reg.INJECT_DROPS, check=False)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """No copy of an injected frame left cut or stomped, and only the frames too long for a
    buffer were dropped."""
    ports = scenario["num_ports"]
    too_long = sum(1 for result in expected.results.values() if result.get("inject_dropped"))
    drops = [data for _, _, address, data, _ in log.reads if address == reg.INJECT_DROPS]
    admission = counter_values(log).get((ports, "drop_admission"))
    tally.check("drops", drops == [too_long] and admission == 0,
                f"INJECT_DROPS reads {drops} against {too_long}, CNT_DROP_ADMISSION of the CPU "
                f"port {admission}")
    for frame in log.tx:
        tally.check("whole", not frame.error and not frame.broken,
                    f"port {frame.port}: frame at cycle {frame.cycle} left with {len(frame.data)} "
                    f"bytes, " + ("cut" if frame.broken else "stomped" if frame.error else "whole"))
