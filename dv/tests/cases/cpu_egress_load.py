"""Copies to a slow CPU from every ingress beside permutation traffic, and a pause of the CPU."""

from common import COUNTERS, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets

CPU_STATION = 0x7D
CPU_SIZE = 128
SIZES = (64, 200, 700, 1518)
# Each ingress offers about half its line rate, a quarter of its frames for the CPU and the
# rest to its own egress of a permutation, which therefore always finds that egress idle.
# The CPU copies come to about a third of what the CPU takes at 30% ready, so none reaches
# the page limit and every one must arrive.
SLOT = 150
CPU_SHARE = 0.25
LENGTH = 24000
IDLE_ROOM = 40
READY = 30
PAUSE = (9000, 12000)
COUNTERS_CPU = COUNTERS + ("drop_cpu_limit",)


def build(seed, ports=8):
    stimulus, rng = new_case("cpu_egress_load", ports, seed)
    configure(stimulus)
    unicast_entries(stimulus, range(ports))
    stimulus.uc_insert(1, packets.mac_bytes(station(CPU_STATION)), stimulus.num_ports)
    stimulus.go()
    stimulus.cpu_ready(READY)
    stimulus.cpu_ready(0, cycle=PAUSE[0])
    stimulus.cpu_ready(READY, cycle=PAUSE[1])

    tag = 0
    cpu_frames = []
    for ingress in range(ports):
        cycle = 20 + rng.randrange(SLOT)
        while cycle < LENGTH:
            if rng.random() < CPU_SHARE:
                data = packets.test_frame(station(CPU_STATION), source(ingress), CPU_SIZE, tag)
                cpu_frames.append(stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8))))
                size = CPU_SIZE
            else:
                egress = (ingress + 1) % ports
                size = rng.choice(SIZES)
                data = packets.test_frame(station(egress), source(ingress), size, tag)
                stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            # Room for the previous copy to leave, so the next one finds its egress idle
            cycle += max(SLOT + rng.randrange(-40, 40), frame_cycles(size, 1) + IDLE_ROOM)
    stimulus.notes["cpu_frames"] = cpu_frames
    stimulus.read_counters(range(stimulus.num_ports + 1), COUNTERS_CPU, cycle=LENGTH + 8000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The specification bounds no CPU copy's wait, so the worst is reported, not judged."""
    delivered = {}
    for beats in log.cpu_frames():
        if len(beats) < 2:
            continue
        body = b""
        for _, data, keep, _ in beats[1:]:
            raw = data.to_bytes(16, "little")
            body += bytes(raw[lane] for lane in range(16) if (keep >> lane) & 1)
        delivered.setdefault(body, beats[0][0])
    frames = {frame["id"]: frame for frame in scenario["frames"]}
    waits = []
    for ident in scenario["notes"]["cpu_frames"]:
        body = bytes.fromhex(frames[ident]["data"])[:-4]
        if body in delivered and ident in log.rx_end:
            waits.append(delivered[body] - log.rx_end[ident])
    tally.check("cpu-load", len(waits) == len(scenario["notes"]["cpu_frames"]),
                f"{len(waits)} of {len(scenario['notes']['cpu_frames'])} CPU copies found on "
                "the CPU stream")
    if waits:
        print(f"CPU copies: wait from frame end to header beat {min(waits)} to {max(waits)} "
              f"cycles, mean {sum(waits) / len(waits):.0f}")
