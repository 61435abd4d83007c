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
# Bad multicast frames from the first 25G port to its two neighbours, both idle
GROUP = 0xE1000030
GROUP_VLAN = 300
GROUP_PORTS = (1, 2)
GROUP_FRAMES = 24
TRAFFIC_START = 9000
IDLE_AFTER = 60
COUNTERS = ("rx_frames", "tx_frames", "drop_fcs", "tx_stomped")


def ring(speed):
    ports = RINGS[speed]
    return [(port, ports[(index + 1) % len(ports)], index) for index, port in enumerate(ports)]


def corrupt(data, position):
    raw = bytearray(eth.with_fcs(data))
    raw[position] ^= 0x81
    return bytes(raw)


def bad_frame(ingress, egress, tag, position):
    return corrupt(packets.test_frame(station(egress), source(ingress), SIZE, tag), position)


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
    ingress = RINGS[SPEED_25G][0]
    members = (1 << ingress) | sum(1 << port for port in GROUP_PORTS)
    stimulus.vlan_write(GROUP_VLAN, members, 0)
    stimulus.mc_insert(GROUP_VLAN, GROUP, members & ~(1 << ingress))

    # Every phase of the egress pattern at SOF and both lanes, the bad byte in the payload or
    # in the FCS itself; a good frame after each keeps the egress honest about what it stomps
    tag = 0
    last = 0
    ring_end = 0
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
            if speed == SPEED_25G:
                ring_end = max(ring_end, cycle)

    # Copies of one bad frame to two idle egresses leave together, both stomped
    cycle = ring_end
    ingress = RINGS[SPEED_25G][0]
    for _ in range(GROUP_FRAMES):
        cycle += rng.randrange(tb.PATTERN_PERIOD)
        data = packets.multicast_frame(GROUP, source(ingress), SIZE, tag, vid=GROUP_VLAN)
        stimulus.frame(ingress, cycle - RESET_CYCLES, corrupt(data, rng.choice((30, SIZE - 1))),
                       lane=rng.choice(LANES), fcs=False)
        tag += 1
        cycle += frame_cycles(SIZE, SPEED_25G) + IDLE_AFTER
        data = packets.multicast_frame(GROUP, source(ingress), SIZE, tag, vid=GROUP_VLAN)
        stimulus.frame(ingress, cycle - RESET_CYCLES, data, lane=rng.choice(LANES))
        tag += 1
        cycle += frame_cycles(SIZE, SPEED_25G) + IDLE_AFTER
    last = max(last, cycle)
    stimulus.notes["phase_sweep"] = {"sizes": [SIZE], "lanes": list(LANES)}
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=last + 3000)
    stimulus.drain = 6000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every copy of a bad frame left stomped on its fast-path cycle."""
    bad = {ident for ident, result in expected.results.items() if result.get("error") == "fcs"}
    wanted = {(copy.frame_id, copy.egress) for copy in expected.copies if copy.frame_id in bad}
    stomped = {(copy.frame_id, copy.egress) for copy, frame in matcher.matched
               if frame.error and copy.fixed_cycle == frame.cycle}
    missing = sorted(wanted - stomped)
    pairs = sum(1 for ident in bad if len([key for key in wanted if key[0] == ident]) == 2)
    tally.check("bad-fast", bool(bad) and pairs == GROUP_FRAMES and not missing,
                f"{len(missing)} of {len(wanted)} copies of bad frames did not leave stomped on "
                f"the launch cycle, first {missing[:5]}; {pairs} bad frames had two copies")
