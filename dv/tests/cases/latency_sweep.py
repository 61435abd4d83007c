"""Fast-path latency over every phase of the egress strobes against the ingress SOF."""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import RESET_CYCLES

SIZES = (64, 65, 1518, 9216)
LANES = (0, 8)
# Each ingress feeds the next port of its speed in a ring, alone in a VLAN of the two
RINGS = {SPEED_25G: (0, 1, 2), SPEED_10G: (3, 4, 5, 6, 7)}
TX_PHASE = {SPEED_25G: 0, SPEED_10G: 7}
VLAN_BASE = 100
# Traffic starts in the first epoch at a fixed cycle, so every SOF falls on a
# known phase. The set-up before it takes under 5,000 cycles.
TRAFFIC_START = 9000
IDLE_AFTER = 60


def ring(speed):
    ports = RINGS[speed]
    return [(port, ports[(index + 1) % len(ports)], index) for index, port in enumerate(ports)]


def frame_data(ingress, egress, size, tag, ptp):
    if not ptp:
        return packets.test_frame(station(egress), source(ingress), size, tag)
    # Odd tags carry PTP, so the message type counts every second tag. Pdelay
    # messages are ten bytes longer and do not fit a 64 or 65-byte frame.
    message = (tag // 2) % (2 if size < 72 else 4)
    if size < 100:
        return packets.ptp_event_ethernet(source(ingress), tag, message, 0x12340, length=size)
    return packets.ptp_event_udp(source(ingress), tag, message, -0x5000, length=size)


def build(seed):
    speeds = {port: speed for speed, ports in RINGS.items() for port in ports}
    stimulus, rng = new_case("latency_sweep", 8, seed, speeds)
    for speed, ports in RINGS.items():
        for index, port in enumerate(ports):
            stimulus.set_speed(port, speed, rx_phase=index, tx_phase=TX_PHASE[speed])
    per_port = {port: {"trailer": 1 + port % 2, "vid": VLAN_BASE + port} for port in speeds}
    per_port[1]["rx_comp"] = 0x0001_2345
    per_port[5]["tx_comp"] = 0x0000_8000
    configure(stimulus, trailer=1, ptp=1, mtu=9216, per_port=per_port)
    for speed in RINGS:
        for ingress, egress, _ in ring(speed):
            stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)
    stimulus.write(reg.DEVICE_ID, 0x3C)

    # Every phase of the egress pattern at SOF, each from the first ingress of the
    # ring whose receive pattern can start a frame there
    tag = 0
    for speed in RINGS:
        plan = {port: [] for port in RINGS[speed]}
        for phase in range(tb.PATTERN_PERIOD):
            for ingress, egress, rx_phase in ring(speed):
                start = (phase - TX_PHASE[speed]) % tb.PATTERN_PERIOD
                if tb.pattern_valid(start, speed, rx_phase):
                    for size in SIZES:
                        for lane in LANES:
                            plan[ingress].append((start, size, lane, egress))
                    break
        for ingress, entries in plan.items():
            rng.shuffle(entries)
            # Cycles of the first epoch count from the reset release
            cycle = TRAFFIC_START + RESET_CYCLES
            for start, size, lane, egress in entries:
                cycle += (start - cycle) % tb.PATTERN_PERIOD
                data = frame_data(ingress, egress, size, tag, ptp=tag % 2 == 1)
                stimulus.frame(ingress, cycle - RESET_CYCLES, data, lane=lane)
                tag += 1
                cycle += frame_cycles(size + 16, speed) + IDLE_AFTER
    stimulus.notes["phase_sweep"] = {"sizes": list(SIZES), "lanes": list(LANES)}
    stimulus.drain = 6000
    return stimulus

