"""A 9,216-byte frame with a trailer into an ingress buffer left with just the room it reserves."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg
from model.switch import PAGES, pages

INGRESS = 0
JUMBO = 9216
# Egress and trailer mode: append at 25G, replace at 25G, append at 10G
TARGETS = ((1, 1), (2, 2), (4, 1))
FILLERS = 200
# One page below the room the jumbo reserves; cpu_limit_edge runs the limit at that room
LIMIT = PAGES - pages(JUMBO) - 1


def build(seed, name="jumbo_trailer_full_buffer", limit=LIMIT, targets=TARGETS):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case(name, 8, seed, speeds)
    per_port = {egress: {"trailer": mode} for egress, mode in targets}
    configure(stimulus, mtu=JUMBO, trailer=0, per_port=per_port)
    for egress, _ in targets:
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)

    # Unknown unicast goes to the CPU alone, and the CPU queue may hold what the jumbo leaves
    stimulus.write(reg.FORWARD_CTRL, 0x22)
    stimulus.write(reg.CPU_PAGE_LIMIT, limit)
    stimulus.go()

    tag = 0
    cycle = 20
    stimulus.cpu_ready(0, cycle=0)
    for egress, _ in targets:
        # Single-page frames the CPU does not read fill its queue up to the limit
        for index in range(FILLERS):
            data = packets.test_frame(packets.mac(0x7000 + tag), source(INGRESS, 1), 64, tag)
            stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)), cpu_must=False)
            tag += 1
            cycle += frame_cycles(64, 1) + 2
        cycle += 200
        data = packets.test_frame(station(egress), source(INGRESS), JUMBO, tag)
        stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(JUMBO, stimulus.pcs[egress]["speed"]) + 400

    stimulus.read_counters([INGRESS], ("drop_cpu_limit", "drop_admission"), cycle=cycle)
    stimulus.cpu_ready(100, cycle=cycle + 200)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The CPU queue must have reached its limit, so the jumbo met a nearly full buffer."""
    reads = [read for read in log.reads
             if read[2] == reg.counter_reg(INGRESS, "drop_cpu_limit")]
    tally.check("full-buffer", bool(reads) and reads[0][3] > 0,
                "CPU queue never reached its page limit, so the buffer was never nearly full")
