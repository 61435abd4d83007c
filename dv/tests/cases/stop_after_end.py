"""Short good frames that end before their port stops and are decided while it is stopped.

Port 1 is store-and-forward and port 3 cut-through, both at 25G. Each sends 64 to 80-byte frames
to a static unicast station and to a small multicast group, and is disabled or soft-reset so that
the stop is in force from about the frame's /T/ to two cycles after its decision cycle. The port
restarts 80 cycles later. Every copy of a frame that ended before the stop is either sent or
counted once in CNT_DROP_DISABLED of its ingress. Before the decision cycle none is sent, and in
the decision cycle or after it either outcome may come, but their sum must be the model's copies.
A frame still arriving at the stop counts as a code error, and only the copies that a decision
before the stop queued may count as disabled drops.
"""

from common import configure, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb

# Ingress, cut-through, unicast egress and multicast group members
PLANS = ((1, 0, 2, (0, 2, 3)), (3, 1, 0, (0, 1, 2)))
GROUP = 0xE1000050
STOPS = {"disable": 0x0, "soft reset": 0x3}
STOP_LEAD = 2
# Stops in force from 3 to 13 cycles after the frame's request
OFFSETS = range(3, 14)
REPEATS = 3
RESTART_AFTER = 80
COUNT_AT = 200
SPACING = 260
SIZES = (64, 80)
READ_COUNTERS = ("drop_disabled", "drop_code")


def build(seed):
    stimulus, rng = new_case("stop_after_end", 4, seed)
    stimulus.notes.update(stop_rule=True, strict_restart=True)
    configure(stimulus, per_port={port: {"cut": cut} for port, cut, _, _ in PLANS})
    for port, _, target, members in PLANS:
        stimulus.uc_insert(1, packets.mac_bytes(station(target)), target)
        stimulus.mc_insert(1, GROUP + port, sum(1 << member for member in members))
    stimulus.go()

    tag = 0
    cycle = 100
    trials = [(plan, kind, offset, to_group) for plan in PLANS for kind in STOPS
              for offset in OFFSETS for to_group in (False, True) for _ in range(REPEATS)]
    rng.shuffle(trials)
    for (port, _, target, _), kind, offset, to_group in trials:
        # A 64-byte frame from lane 0 leaves the most cycles between its /T/ and its decision
        size = rng.choice((SIZES[0], rng.randint(*SIZES)))
        lane = 0 if size == SIZES[0] else rng.choice((0, 8))
        if to_group:
            data = packets.multicast_frame(GROUP + port, source(port), size, tag)
        else:
            data = packets.test_frame(station(target), source(port), size, tag)
        stimulus.frame(port, cycle, data, lane=lane)
        control = reg.port_reg(port, reg.PORT_CTRL)
        stimulus.write(control, STOPS[kind], cycle=cycle + offset - STOP_LEAD)
        stimulus.write(control, 0x1, cycle=cycle + offset - STOP_LEAD + RESTART_AFTER)
        stimulus.read_counters([port], READ_COUNTERS, cycle=cycle + COUNT_AT)
        tag += 1
        cycle += SPACING
    stimulus.notes["max_cycles"] = 200_000
    return stimulus


def counter_steps(log):
    """(issue, port, counter, value) of every counter read, in order."""
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    steps = []
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        steps.append((low[0], port, reg.COUNTERS[offset // 8], low[3] | (high[3] << 32)))
    return steps


def check(tally, expected, log, matcher, scenario):
    """Per frame, copies sent at the pins plus the rise of CNT_DROP_DISABLED must equal the
    model's copies, with nothing sent where the stop came before the decision cycle."""
    sent = {}
    for frame in log.tx:
        sent.setdefault(frame.data[:56], []).append(frame)
    steps = counter_steps(log)
    frames = sorted((sof, ident) for ident, (_, sof, _) in log.rx.items())
    last = {}
    reached = {}
    for sof, ident in frames:
        port, _, _ = log.rx[ident]
        speed = scenario["pcs"][str(port)]["speed"]
        phase = scenario["pcs"][str(port)]["rx_phase"]
        end = log.rx_end.get(ident, sof)
        decided = tb.strobe_after(sof, tb.DECISION_VALID[speed], speed, phase) + tb.DECISION_DELAY
        stops = [start for stop_port, start, _ in expected.stopped
                 if stop_port == port and sof < start <= sof + 40]
        if not stops:
            tally.check("stop", False, f"frame {ident}: no stop of port {port} after its /S/")
            continue
        stop = min(stops)
        result = expected.results.get(ident, {})
        copies = [copy for copy in result.get("copies", []) if not copy.stomp]
        head = bytes.fromhex(expected.frames[ident]["data"])[:56]
        out = [frame for frame in sent.get(head, []) if not frame.error]
        stomped = [frame for frame in sent.get(head, []) if frame.error]

        # Counter rise from the read before this frame to the first read after it
        after = [(issue, value) for issue, read_port, name, value in steps
                 if read_port == port and name == "drop_disabled" and issue > sof]
        if not after:
            tally.check("counter", False, f"frame {ident}: CNT_DROP_DISABLED not read after it")
            continue
        value = after[0][1]
        rise = value - last.get(port, 0)
        last[port] = value

        label = (f"frame {ident} on port {port}: /S/ {sof}, /T/ {end}, decision {decided}, "
                 f"stop {stop}, model copies {len(copies)}, sent {len(out)}, stomped "
                 f"{len(stomped)}, CNT_DROP_DISABLED up {rise}")
        if stop <= end:
            reached.setdefault((port, "cut"), 0)
            reached[(port, "cut")] += 1
            # A frame decided before the stop keeps its queued copies until their heads drop them
            mapped = bin(result.get("decision", {}).get("map", 0)).count("1")
            allowed = 0 if stop < decided else mapped
            tally.check("cut", result.get("error") == "code" and not out and rise <= allowed,
                        f"{label}: a frame cut by the stop before its decision counts as a code "
                        f"error alone, one decided first at most {allowed} disabled drops")
            continue
        tally.check("model", len(copies) > 0 and result.get("error") is None,
                    f"{label}: the model gives no good copies")
        phase_name = "before" if stop < decided else "at" if stop == decided else "after"
        reached[(port, phase_name)] = reached.get((port, phase_name), 0) + 1
        tally.check("sum", not stomped and len(out) + rise == len(copies),
                    f"{label}: every copy is sent or counted once")
        if stop < decided:
            tally.check("before", not out, f"{label}: no copy may leave")

    for port, _, _, _ in PLANS:
        counts = {key[1]: count for key, count in reached.items() if key[0] == port}
        print(f"port {port}: stops reached {counts}")
        for phase_name in ("before", "at", "after"):
            tally.check("exercised", reached.get((port, phase_name), 0) > 0,
                        f"port {port}: no stop {phase_name} the decision of a frame that had "
                        "ended")
