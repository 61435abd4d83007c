"""A frame to an idle 10G egress while its ingress reads three stored 10G copies and a CPU copy."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets
from model import timebase as tb

INGRESS = 0
STORED = (1, 2, 3)
# Ports 4 to 6 hold egresses 1 to 3 with a jumbo each while the ingress fills its queues
HOLDERS = (4, 5, 6)
IDLE = (7, 4)
JUMBO = 9216
STORED_SIZE = 1518
CPU_SIZE = 512
CPU_STATION = 0x7E
ROUNDS = 3
ROUND_CYCLES = 5000
# Cycles from a SOF to the latest decision of a 10G frame, at most the launch cycle
DECISION = tb.L_LAUNCH[SPEED_10G]


def cpu_station():
    return station(CPU_STATION)


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(ports)}
    stimulus, rng = new_case("fastpath_streams_busy", ports, seed, speeds)
    per_port = {port: {"mtu": JUMBO} for port in HOLDERS}
    configure(stimulus, per_port=per_port)
    unicast_entries(stimulus, STORED + IDLE)
    stimulus.uc_insert(1, packets.mac_bytes(cpu_station()), stimulus.num_ports)
    stimulus.go()

    tag = 0
    probes = []
    for round_index in range(ROUNDS):
        base = 20 + round_index * ROUND_CYCLES
        for holder, egress in zip(HOLDERS, STORED):
            data = packets.test_frame(station(egress), source(holder), JUMBO, tag)
            stimulus.frame(holder, base, data, lane=0)
            tag += 1
        jumbo_end = base + frame_cycles(JUMBO, SPEED_10G)

        # Three stored copies queued behind the jumbos, then a CPU copy that ends just after
        # the jumbos leave, so four streams of the ingress read at once
        cycle = jumbo_end - 3 * frame_cycles(STORED_SIZE, SPEED_10G) - 40
        for egress in STORED:
            data = packets.test_frame(station(egress), source(INGRESS, round_index), STORED_SIZE,
                                      tag)
            stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            cycle += frame_cycles(STORED_SIZE, SPEED_10G) + 4
        data = packets.test_frame(cpu_station(), source(INGRESS, round_index), CPU_SIZE, tag)
        stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(CPU_SIZE, SPEED_10G) + rng.randrange(2, 6)

        # Probes to idle egresses with no other requester, the first right behind the CPU frame
        for egress in IDLE:
            data = packets.test_frame(station(egress), source(INGRESS, round_index), 64, tag)
            probes.append(stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8))))
            tag += 1
            cycle += frame_cycles(64, SPEED_10G) + 60
    stimulus.notes["probes"] = probes
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS,
                           cycle=20 + ROUNDS * ROUND_CYCLES + 3000)
    return stimulus


def tx_end(frame, speed):
    return frame.cycle + int((8 + len(frame.data)) / tb.bytes_per_cycle(speed)) + 1


def check(tally, expected, log, matcher, scenario):
    """Each first probe must meet three stored copies on the wire across its decision."""
    departures = {}
    for copy, frame in matcher.matched:
        departures[copy.frame_id] = frame
    probes = scenario["notes"]["probes"]
    for probe in probes[::len(IDLE)]:
        if probe not in log.rx:
            tally.check("streams-busy", False, f"probe {probe} was never sent")
            continue
        _, sof, _ = log.rx[probe]
        decided = sof + DECISION
        # The three 1,518-byte frames sent just before the CPU frame and the probe
        stored = [probe - 1 - offset for offset in (3, 2, 1)]
        for ident in stored:
            frame = departures.get(ident)
            busy = frame is not None and frame.cycle <= decided < tx_end(frame, SPEED_10G)
            tally.check("streams-busy", busy, f"stored copy of frame {ident} not on the wire "
                        f"across the decision of probe {probe} at cycle {decided}")
        cpu_ident = probe - 1
        cpu_end = [beats[-1][0] for beats in log.cpu_frames() if len(beats) > 1
                   and beats[0][0] >= log.rx_end.get(cpu_ident, 0)]
        tally.check("streams-busy", bool(cpu_end) and cpu_end[0] > sof,
                    f"CPU copy of frame {cpu_ident} delivered before the SOF of probe {probe}")
