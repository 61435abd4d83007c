"""Wait of copies to the CPU while the CPU keeps tready up and their ingresses keep every read
stream busy with long copies to 10G egresses."""

import os
import re

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station
from common import cpu_waits, unicast_entries
from model import packets

CPU_STATION = 0x7E
CPU_SIZE = 128
LONG = 1518
SLOW_EGRESSES = (4, 5, 6)
# Ingress 0 sends long frames to the three 10G egresses in turn at about 85% of its line rate,
# so each runs at about 70% and the ingress reads on several streams at once. Every third slot a
# CPU frame follows the long one. Ingresses 1 to 3 and port 7 at 10G send only CPU frames, which
# keeps several sources asking for the CPU egress.
LOADED = (0,)
CPU_ONLY = (1, 2, 3, 7)
LENGTH = 30000
SLOT = int(frame_cycles(LONG, SPEED_25G) / 0.85)
CPU_GAP = 500
READY = 100
COUNTERS_CPU = ("rx_frames", "tx_frames", "drop_cpu_limit", "drop_admission")
INTERFACE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "doc",
                         "interface.rst")
CPU_COLUMN = "copy to the CPU egress"
# Figures of the interface specification's section Service bound for the 8-port build: the
# age A, the crossbar ports N, the longest grant-to-release time X and the CPU egress FIFO F
AGE = 128
XPORTS = 9
TRANSFER = 1549
CPU_FIFO_WORDS = 640


def stated_cpu_bound(ports):
    """The bound of a copy to the CPU egress in the table of the interface
    specification's section Service bound, or None where none is stated."""
    try:
        with open(INTERFACE) as handle:
            text = handle.read()
    except OSError:
        return None
    section = re.search(r"^Service bound\n~+\n(.*?)(?=^\S[^\n]*\n~+\n)", text, re.S | re.M)
    if section is None:
        return None
    for table in section.group(1).split(".. list-table::")[1:]:
        rows = []
        for line in table.splitlines():
            cell = re.match(r"\s*(\* )?- (.*)$", line.strip())
            if cell:
                if cell.group(1) or not rows:
                    rows.append([])
                rows[-1].append(cell.group(2).strip())
            elif line and not line.startswith(" "):
                break
        if not rows or CPU_COLUMN not in rows[0]:
            continue
        column = rows[0].index(CPU_COLUMN)
        for row in rows[1:]:
            if row[0] == f"{ports}-port" and column < len(row):
                figure = row[column].replace(",", "")
                return int(figure) if figure.isdigit() else None
    return None


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("cpu_service_bound", 8, seed, speeds)
    configure(stimulus)
    unicast_entries(stimulus, range(8))
    stimulus.uc_insert(1, packets.mac_bytes(station(CPU_STATION)), stimulus.num_ports)
    stimulus.go()
    stimulus.cpu_ready(READY)

    cpu_frames = []
    for offset, ingress in enumerate(LOADED):
        cycle = 20 + offset * SLOT // 2
        slot = 0
        while cycle < LENGTH:
            egress = SLOW_EGRESSES[(slot + offset) % len(SLOW_EGRESSES)]
            tag = len(stimulus.frames)
            data = packets.test_frame(station(egress), source(ingress), LONG, tag)
            stimulus.frame(ingress, cycle, data)
            if slot % 3 == 2:
                after = cycle + frame_cycles(LONG, SPEED_25G) + 2
                tag = len(stimulus.frames)
                data = packets.test_frame(station(CPU_STATION), source(ingress), CPU_SIZE, tag)
                cpu_frames.append(stimulus.frame(ingress, after, data))
            slot += 1
            cycle += SLOT
    for ingress in CPU_ONLY:
        speed = stimulus.pcs[ingress]["speed"]
        cycle = 20 + rng.randrange(CPU_GAP)
        while cycle < LENGTH:
            tag = len(stimulus.frames)
            size = rng.choice((64, CPU_SIZE, 512))
            data = packets.test_frame(station(CPU_STATION), source(ingress), size, tag)
            cpu_frames.append(stimulus.frame(ingress, cycle, data))
            cycle += frame_cycles(size, speed) + CPU_GAP + rng.randrange(100)
    stimulus.notes["cpu_frames"] = cpu_frames
    stimulus.notes["cpu_bound"] = stated_cpu_bound(8)
    stimulus.notes["cpu_drained_before_counters"] = True
    stimulus.read_counters(range(stimulus.num_ports + 1), COUNTERS_CPU, cycle=LENGTH + 6000)
    stimulus.drain = 2000
    return stimulus


def cpu_arrivals(log):
    """First beat cycle of each frame on m_axis, by the tag it carries."""
    arrivals = {}
    for beats in log.cpu_frames():
        if len(beats) < 3:
            continue
        body = beats[1][1].to_bytes(16, "little") + beats[2][1].to_bytes(16, "little")
        tag = int.from_bytes(body[14:18], "big")
        arrivals.setdefault(tag, beats[0][0])
    return arrivals


def check(tally, expected, log, matcher, scenario):
    # The wait counts from the frame's last byte at the pins, since a copy to the CPU is
    # always stored whole first
    arrivals = cpu_arrivals(log)
    waits = cpu_waits(tally, log, scenario, arrivals)
    if not waits:
        return
    worst = waits[-1]
    loaded = [wait for wait, _, ingress in waits if ingress in LOADED]
    median = waits[len(waits) // 2][0]
    print(f"CPU copies delivered {len(waits)} of {len(scenario['notes']['cpu_frames'])}, wait "
          f"from the frame's end to its header beat: median {median}, worst {worst[0]} cycles "
          f"(frame {worst[1]} from port {worst[2]}), worst from a loaded ingress "
          f"{max(loaded) if loaded else None}, tready {READY}%")
    # The bound counts from the cycle after the arbiter first sees the request
    # to the grant, and a copy to the CPU is requested only once its frame is
    # stored whole and sends its header beat after its grant, so the wait
    # measured here is never shorter than the one the bound covers
    bound = scenario["notes"].get("cpu_bound")
    tally.check("cpu-bound", bound is not None,
                "the interface states no service bound for copies to the CPU egress "
                "in an 8-port build")
    formula = AGE + XPORTS * (2 * TRANSFER + 2 * CPU_FIFO_WORDS + 24)
    tally.check("cpu-bound", bound == formula, f"the interface's table gives {bound} cycles "
                f"and its formula A + N (2X + 2F + 24) gives {formula}")
    if bound is not None:
        tally.check("cpu-bound", worst[0] <= bound, f"worst CPU copy wait {worst[0]} cycles "
                    f"above the bound of {bound}")
