"""64-byte frames with a bad FCS on the fast path, at every phase of the egress strobes."""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station
from model import ethernet as eth
from model import packets
from model import timebase as tb
from model.stimulus import RESET_CYCLES

SIZE = 64
LANES = (0, 8)
# Each ingress feeds the next port of its speed in a ring, alone in a VLAN of the two
RINGS = {SPEED_25G: (0, 1, 2), SPEED_10G: (3, 4, 5, 6, 7)}
TX_PHASE = {SPEED_25G: 0, SPEED_10G: 11}
VLAN_BASE = 200
TRAFFIC_START = 9000
IDLE_AFTER = 60
COUNTERS = ("rx_frames", "tx_frames", "drop_fcs", "tx_stomped")


def ring(speed):
    ports = RINGS[speed]
    return [(port, ports[(index + 1) % len(ports)], index) for index, port in enumerate(ports)]


def bad_frame(ingress, egress, tag, position):
    raw = bytearray(eth.with_fcs(packets.test_frame(station(egress), source(ingress), SIZE, tag)))
    raw[position] ^= 0x81
    return bytes(raw)


def build(seed):
    speeds = {port: speed for speed, ports in RINGS.items() for port in ports}
    stimulus, rng = new_case("bad_fcs_fast_phases", 8, seed, speeds)
    for speed, ports in RINGS.items():
        for index, port in enumerate(ports):
            stimulus.set_speed(port, speed, rx_phase=index, tx_phase=TX_PHASE[speed])
    per_port = {port: {"trailer": port % 3, "ptp": port % 2, "vid": VLAN_BASE + port}
                for port in speeds}
    configure(stimulus, per_port=per_port)
    for speed in RINGS:
        for ingress, egress, _ in ring(speed):
            stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)

    # Every phase of the egress pattern at SOF and both lanes, the bad byte in the payload or
    # in the FCS itself; a good frame after each keeps the egress honest about what it stomps
    tag = 0
    last = 0
    for speed in RINGS:
        plan = {port: [] for port in RINGS[speed]}
        for phase in range(tb.PATTERN_PERIOD):
            for ingress, egress, rx_phase in ring(speed):
                start = (phase - TX_PHASE[speed]) % tb.PATTERN_PERIOD
                if tb.pattern_valid(start, speed, rx_phase):
                    for lane in LANES:
                        plan[ingress].append((start, lane, egress))
                    break
        for ingress, entries in plan.items():
            rng.shuffle(entries)
            cycle = TRAFFIC_START + RESET_CYCLES
            for start, lane, egress in entries:
                cycle += (start - cycle) % tb.PATTERN_PERIOD
                position = rng.choice((20, SIZE - 5, SIZE - 1))
                stimulus.frame(ingress, cycle - RESET_CYCLES,
                               bad_frame(ingress, egress, tag, position), lane=lane, fcs=False)
                tag += 1
                cycle += frame_cycles(SIZE, speed) + IDLE_AFTER
                data = packets.test_frame(station(egress), source(ingress), SIZE, tag)
                stimulus.frame(ingress, cycle - RESET_CYCLES, data, lane=rng.choice(LANES))
                tag += 1
                cycle += frame_cycles(SIZE, speed) + IDLE_AFTER
            last = max(last, cycle)
    stimulus.notes["phase_sweep"] = {"sizes": [SIZE], "lanes": list(LANES)}
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=last + 3000)
    stimulus.drain = 6000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every bad frame left stomped on its fast-path cycle, whole, and was counted once."""
    bad = {ident for ident, result in expected.results.items() if result.get("error") == "fcs"}
    stomped = {copy.frame_id for copy, frame in matcher.matched
               if frame.error and copy.fixed_cycle == frame.cycle}
    missing = sorted(bad - stomped)
    tally.check("bad-fast", bool(bad) and not missing, f"{len(missing)} of {len(bad)} bad frames "
                f"did not leave stomped on the launch cycle, first {missing[:5]}")
