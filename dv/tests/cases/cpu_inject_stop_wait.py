"""Stops of the CPU port while an inject header waits for room in the CPU port's buffer.

Each round injects a 1,500-byte frame to a 10G port, which takes six of the eight pages of
the CPU port's buffer, then a 1,400-byte frame to the same port, whose header is taken and
then waits for room. The CPU port is disabled or put in soft reset while it waits and runs
again 40 cycles later. The waiting packet was being injected, so it is dropped and counted in
INJECT_DROPS, and its remaining beats are discarded up to tlast. The next round's first
frame shows that the stream is taken again from the next header on.
"""

from common import SPEED_10G, configure, new_case, station
from model import packets
from model import registers as reg

EGRESS = 1
FIRST_SIZE = 1500
WAITING_SIZE = 1400
ROUNDS = 8
ROUND_CYCLES = 1600
# Cycles from the round's start to the stop write, aimed 10 to 70 cycles after the second
# header is taken; the stop's place is measured from the log
STOP_AT = 160
STOP_SPREAD = 30
RESTART_AFTER = 40
STOP_WINDOW = (10, 70)


def build(seed):
    stimulus, rng = new_case("cpu_inject_stop_wait", 4, seed, {EGRESS: SPEED_10G})
    stimulus.notes.update(stop_rule=True)
    configure(stimulus, mtu=2000)
    stimulus.go()
    control = reg.port_reg(stimulus.num_ports, reg.PORT_CTRL)
    cycle = 100
    for index in range(ROUNDS):
        first = packets.test_frame(station(EGRESS), packets.mac(0x7700 + index), FIRST_SIZE + 4,
                                   2 * index)
        waiting = packets.test_frame(station(EGRESS), packets.mac(0x7800 + index),
                                     WAITING_SIZE + 4, 2 * index + 1)
        stimulus.inject(cycle, 1 << EGRESS, first)
        stimulus.inject(cycle, 1 << EGRESS, waiting)
        stop = cycle + STOP_AT + rng.randrange(STOP_SPREAD)
        stimulus.write(control, 0x3 if index % 2 else 0x0, cycle=stop)
        stimulus.write(control, 0x1, cycle=stop + RESTART_AFTER)
        cycle += ROUND_CYCLES
    # One more frame after the last restart
    last = packets.test_frame(station(EGRESS), packets.mac(0x7900), 200, 2 * ROUNDS)
    stimulus.inject(cycle, 1 << EGRESS, last)
    stimulus.read(reg.INJECT_DROPS, cycle=cycle + 1500, check=False)
    stimulus.read_counters([stimulus.num_ports], ("drop_disabled",))
    stimulus.notes["max_cycles"] = cycle + 20_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """INJECT_DROPS against the packets that the model finds cut by a stop, and the place of
    each stop after the header of the packet waiting for room."""
    cpu = scenario["num_ports"]
    drops = [data for _, _, address, data, _ in log.reads if address == reg.INJECT_DROPS]
    tally.check("inject-drops", bool(drops), "INJECT_DROPS was not read")
    if drops:
        wanted = len(expected.inject_cut)
        tally.check("inject-drops", drops[-1] == wanted, f"INJECT_DROPS reads {drops[-1]}, "
                    f"expected {wanted}: the packets cut by a stop while their header waited "
                    f"for room are {sorted(expected.inject_cut)}")

    # Each stop should fall 10 to 70 cycles after a waiting packet's header was taken
    injects = scenario["injects"]
    waiting = {inject["id"] for inject in injects
               if len(inject["body"]) // 2 == WAITING_SIZE}
    accepted = sorted((cycle, ident) for ident, cycle in log.injects.items() if ident in waiting)
    reached = 0
    for port, start, _ in expected.stopped:
        if port != cpu:
            continue
        before = [(start - cycle, ident) for cycle, ident in accepted if cycle < start]
        if before and STOP_WINDOW[0] <= min(before)[0] <= STOP_WINDOW[1]:
            reached += 1
        else:
            print(f"stop at {start}: the last waiting header was taken "
                  f"{min(before)[0] if before else 'never'} cycles before")
    tally.check("exercised", reached == ROUNDS, f"{reached} of {ROUNDS} stops fell "
                f"{STOP_WINDOW[0]} to {STOP_WINDOW[1]} cycles after a waiting header")
    for ident in sorted(waiting):
        sent = [frame.cycle for frame in log.tx if frame.port == EGRESS and len(frame.data) >= 20
                and int.from_bytes(frame.data[14:18], "big") == ident]
        if ident in expected.inject_cut:
            tally.check("inject-cut", not sent, f"packet {ident}, header taken at "
                        f"{log.injects.get(ident)} and cut by a stop, left port {EGRESS} at "
                        f"{sent}")
