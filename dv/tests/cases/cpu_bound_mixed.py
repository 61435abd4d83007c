"""Wait of copies to the CPU (IGMP traps and CPU copies of a multicast group) while every line
egress is loaded and the CPU keeps tready high.

Each 25G ingress sends to the next 25G egress and to one 10G egress, and each 10G ingress to the
next 10G egress, which loads the 25G egresses to about 80% and the 10G ones to about 93% with
frames of 64 to 1,518 bytes. Among them every ingress sends IGMP reports, which are trapped to
the CPU alone, and frames to a multicast group whose map holds two 25G egresses and the CPU.
Every ingress is in store-and-forward mode, so every copy is read from the buffer and the CPU
copies compete with the line copies for the read streams. The wait of a CPU copy counts from its
frame's last byte at the ingress pins, since a copy to the CPU is stored whole first, to its
header beat on m_axis.
"""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station
from common import cpu_waits, unicast_entries
from model import packets
from model import registers as reg

GROUP = 0xE1070707
# Two 25G egresses, since the 10G ones already run at about 93% without the group
GROUP_PORTS = (2, 3)
LENGTH = 30000
SIZES = (64, 128, 512, 1518)
# One frame in CPU_EVERY of each ingress goes to the CPU, half of them IGMP reports
CPU_EVERY = 9
COUNTERS_CPU = ("rx_frames", "tx_frames", "drop_cpu_limit", "drop_admission")
# Service bound of copies to the CPU egress in cycles for the 8-port build, while the CPU keeps
# tready high, as the interface states it, and the size of the CPU
# egress FIFO in words. The bound counts to the copy's grant, while the pins show its header
# beat, so the wait seen may add the FIFO ahead of it (2F, a beat a cycle with at most one event
# message between frames) and its own read (X, 1,549 cycles with frames of up to 1,518 bytes).
CPU_BOUND = 39_746
CPU_FIFO_WORDS = 640
READ_BOUND = 1549


def targets(ingress):
    """Line egresses of an ingress with the share of its line rate sent to each."""
    if ingress < 4:
        return ((ingress + 1) % 4, 0.8), (4 + ingress, 0.14)
    return ((4 + (ingress - 3) % 4, 0.58),)


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("cpu_bound_mixed", 8, seed, speeds)
    # Every ingress stores and forwards, so that every copy is read from its buffer beside the
    # CPU copies. With cut-through the model's guess of when a backed-up egress goes idle
    # decides the fast path, and under this load it missed by up to 180 cycles.
    configure(stimulus, cut=0)
    cpu = stimulus.num_ports
    unicast_entries(stimulus, range(8))
    stimulus.mc_insert(1, GROUP, sum(1 << port for port in GROUP_PORTS) | (1 << cpu))
    stimulus.go()
    stimulus.cpu_ready(100)

    cpu_frames = []
    tag = 0
    for ingress in range(8):
        speed = stimulus.pcs[ingress]["speed"]
        choices = targets(ingress)
        share = sum(weight for _, weight in choices)
        cycle = 20 + rng.randrange(40)
        count = 0
        while cycle < LENGTH:
            count += 1
            if count % CPU_EVERY == 0:
                if rng.random() < 0.5:
                    data = packets.igmp_report(source(ingress), 0xE1000100 + ingress, tag)
                else:
                    data = packets.multicast_frame(GROUP, source(ingress), rng.choice(SIZES[:3]),
                                                   tag)
                cpu_frames.append(stimulus.frame(ingress, cycle, data,
                                                 lane=rng.choice((0, 8))))
                size = len(data) + 4
            else:
                pick = rng.random() * share
                egress = choices[0][0] if pick < choices[0][1] else choices[-1][0]
                size = rng.choice(SIZES)
                data = packets.test_frame(station(egress), source(ingress), size, tag)
                stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            length = frame_cycles(size, speed)
            cycle += length + int(length * (1 - share) / share)
    stimulus.notes["cpu_frames"] = cpu_frames
    stimulus.notes["cpu_drained_before_counters"] = True
    stimulus.read_counters(range(cpu + 1), COUNTERS_CPU, cycle=LENGTH + 8000)
    stimulus.drain = 2000
    stimulus.notes["max_cycles"] = LENGTH + 40000
    return stimulus


def cpu_arrivals(expected, log):
    """First beat cycle of each frame on m_axis, found by its bytes among the model's CPU
    copies, since IGMP reports and UDP frames carry their tag deeper than test frames."""
    by_body = {}
    for copy in expected.cpu_copies:
        by_body.setdefault(bytes(copy.body), copy.frame_id)
    arrivals = {}
    for beats in log.cpu_frames():
        if len(beats) < 2:
            continue
        data = b""
        for _, tdata, keep, _ in beats[1:]:
            raw = tdata.to_bytes(16, "little")
            data += bytes(raw[lane] for lane in range(16) if (keep >> lane) & 1)
        ident = by_body.get(data)
        if ident is not None:
            arrivals.setdefault(ident, beats[0][0])
    return arrivals


def check(tally, expected, log, matcher, scenario):
    arrivals = cpu_arrivals(expected, log)
    waits = cpu_waits(tally, log, scenario, arrivals)
    if not waits:
        return
    worst = waits[-1]
    median = waits[len(waits) // 2][0]
    by_speed = {}
    for wait, _, ingress in waits:
        key = "25G" if scenario["pcs"][str(ingress)]["speed"] == SPEED_25G else "10G"
        by_speed[key] = max(by_speed.get(key, 0), wait)
    loads = {}
    for frame in log.tx:
        loads[frame.port] = loads.get(frame.port, 0) + len(frame.data) + 20
    busy = {port: round(total / (LENGTH * 16 * (20 if scenario["pcs"][str(port)]["speed"]
                                                 else 8) / 33), 2)
            for port, total in sorted(loads.items())}
    print(f"CPU copies delivered {len(waits)} of {len(scenario['notes']['cpu_frames'])}, wait "
          f"from the frame's end to its header beat: median {median}, worst {worst[0]} cycles "
          f"(frame {worst[1]} from port {worst[2]}), worst by ingress speed {by_speed}; line "
          f"egress load over the traffic span {busy}")
    limit = CPU_BOUND + 2 * CPU_FIFO_WORDS + READ_BOUND
    print(f"bound at the pins {limit} cycles (grant bound {CPU_BOUND})")
    for wait, ident, ingress in waits:
        tally.check("cpu-bound", wait <= limit, f"CPU copy of frame {ident} from port "
                    f"{ingress} waited {wait} cycles, above the bound of {limit} at the "
                    f"pins")
