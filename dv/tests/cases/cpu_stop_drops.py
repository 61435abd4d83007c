"""Stops and soft resets of the CPU port while copies to it are read and delivered.

Two ingresses send long frames to the CPU, so that most stops find a copy on its way into
the CPU egress. Every copy to the CPU must reach it, fail admission or the CPU page limit,
be dropped at its queue head (CNT_DROP_DISABLED of its ingress) or be dropped at the CPU
egress (CNT_DROP_STOPPED of the CPU port), and be counted exactly once.
"""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

CPU_STATION = 0x7D
SOURCES = {0: 200, 5: 420}
SIZES = (1024, 1518)
STOPS = 16
STOP_SPACING = 1500
START = 200
INGRESS_COUNTERS = ("drop_disabled", "drop_admission", "drop_cpu_limit")
CPU_COUNTERS = ("tx_frames", "drop_stopped")


def build(seed):
    stimulus, rng = new_case("cpu_stop_drops", 8, seed, {5: SPEED_10G})
    stimulus.notes["strict_restart"] = True
    configure(stimulus)
    stimulus.uc_insert(1, packets.mac_bytes(station(CPU_STATION)), stimulus.num_ports)
    stimulus.go()
    stimulus.cpu_ready(100)

    end = START + STOPS * STOP_SPACING
    tag = 0
    for ingress, spacing in SOURCES.items():
        speed = stimulus.pcs[ingress]["speed"]
        cycle = START + rng.randrange(40)
        while cycle < end:
            size = rng.choice(SIZES)
            data = packets.test_frame(station(CPU_STATION), source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            cycle += max(frame_cycles(size, speed), spacing + rng.randrange(-30, 30))

    # Stops of either kind at a new point of the traffic each time
    control = reg.port_reg(stimulus.num_ports, reg.PORT_CTRL)
    for index in range(STOPS):
        stop_at = START + index * STOP_SPACING + 300 + rng.randrange(STOP_SPACING - 600)
        stimulus.write(control, 0x3 if index % 2 else 0x0, cycle=stop_at)
        stimulus.write(control, 0x1, cycle=stop_at + rng.randrange(10, 120))

    stimulus.read_counters([stimulus.num_ports], CPU_COUNTERS, cycle=end + 6000)
    stimulus.read_counters(SOURCES, INGRESS_COUNTERS)
    stimulus.notes["max_cycles"] = end + 30_000
    return stimulus


def counter_values(log):
    values = {}
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        values[(port, reg.COUNTERS[offset // 8])] = low[3] | (high[3] << 32)
    return values


def check(tally, expected, log, matcher, scenario):
    cpu = expected.num_ports
    values = counter_values(log)
    wanted = [(cpu, name) for name in CPU_COUNTERS]
    wanted += [(port, name) for port in SOURCES for name in INGRESS_COUNTERS]
    missing = [key for key in wanted if key not in values]
    tally.check("count", not missing, f"counters not read: {missing}")
    if missing:
        return
    offered = len(expected.cpu_copies)
    delivered = sum(1 for beats in log.cpu_frames() if len(beats) > 1)
    queue = sum(values[(port, "drop_disabled")] for port in SOURCES)
    refused = sum(values[(port, "drop_admission")] + values[(port, "drop_cpu_limit")]
                  for port in SOURCES)
    stopped = values[(cpu, "drop_stopped")]
    print(f"CPU copies {offered}, delivered {delivered}, refused {refused}, dropped at the "
          f"queues {queue}, dropped at the CPU egress {stopped}")
    tally.check("count", values[(cpu, "tx_frames")] == delivered,
                f"tx_frames of the CPU port {values[(cpu, 'tx_frames')]}, {delivered} delivered")
    tally.check("count", delivered + refused + queue + stopped == offered,
                f"{delivered} delivered, {refused} refused, {queue} dropped at the queues and "
                f"{stopped} at the CPU egress, against {offered} CPU copies")
    tally.check("count", stopped > 0, "no stop caught a copy arriving at the CPU egress")
