"""Ingress stops swept across the forwarding decision of one frame at a time, for each frame shape.

Ports 0 to 3 run at 25G and 4 to 7 at 10G. Ports 0 and 4 are the ingresses, and each sends to the
other three ports of its speed. The first of them (1 or 5) is idle, and before every trial the CPU
injects a long frame to the other two (2 and 3, or 6 and 7) that is on their wire across the
frame's decision cycle D. The shapes are unicast to the idle or to a busy egress, multicast to
the idle egress and one or two busy ones, multicast to the idle egress and the CPU, a frame that
its VLAN drops, and short frames of 64 to 80 bytes (unicast, multicast, with a CPU copy, and
dropped by the VLAN). Each shape runs in cut-through and then in store-and-forward mode. The
ingress is disabled or put in soft reset so that the stop is in force from each cycle of D - 2 to
D + 4, at 10G also around the final decision, and for short frames around the frame's /T/ at the
pins. The port restarts before the next trial. The two ingresses run their trials side by side, and their counters are read after
every round.

The copies owed are those of the model's decision. Each must be sent whole, sent stomped or
counted once in CNT_DROP_DISABLED of the ingress, as the rules of port enable and soft reset give
them for a stop before, in or after the decision and for a frame whose /T/ came before the stop.
At 25G that decision is D. At 10G it is the final decision in V3 + 3, and a frame cut before it
keeps only the stomped copies that the early decision launched at D.
"""

from common import SPEED_10G, SPEED_25G, configure, counter_reads, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import RESET_CYCLES
from stop_common import DROP_STOPPED, drop_stopped_reg

NUM_PORTS = 8
# Ingress, idle egress and busy egresses of each speed
GROUPS = {SPEED_25G: (0, 1, (2, 3)), SPEED_10G: (4, 5, (6, 7))}
SPEED_NAMES = {SPEED_25G: "25G", SPEED_10G: "10G"}
VLAN_OUT = 30
GROUP_BASE = 0xE1000100
LONG_SHAPES = ("unicast idle", "unicast busy", "multicast 1+1", "multicast 1+2", "cpu copy",
               "vlan drop")
SHORT_SHAPES = ("short unicast", "short multicast", "short cpu copy", "short vlan drop")
MULTICAST_SHAPES = ("multicast 1+1", "multicast 1+2", "cpu copy", "short multicast",
                    "short cpu copy")
MODES = ("cut", "store")
STOPS = {"disable": 0x0, "soft reset": 0x3}
IN_FORCE = 2
# Stops in force from D - 2 to D + 4, and around the /T/ of a short frame
DECISION_OFFSETS = range(-2, 5)
END_OFFSETS = range(-1, 3)
# Final decision of a 10G frame, three cycles after the third receive valid
FINAL_VALID = 3
LONG_SIZES = {SPEED_25G: (200, 400), SPEED_10G: (300, 420)}
SHORT_SIZES = (64, 80)

# Round layout in cycles at the pins, from the round's start. An injected frame leaves its egress
# some 130 (10G) to 220 (25G) cycles after the inject, so the CPU goes first.
TRAFFIC_START = 12000
ROUND = 760
BLOCKER_AT = {SPEED_25G: 0, SPEED_10G: 90}
BLOCKER_SIZE = {SPEED_25G: 1100, SPEED_10G: 640}
FRAME_AT = {SPEED_25G: 232, SPEED_10G: 300}
STOP_LENGTH = 40
READ_AT = 600
MODE_GAP = 1500
COUNTERS_READ = ("drop_disabled", "drop_code", "drop_vlan")
FINAL_COUNTERS = ("drop_admission", "drop_cpu_limit")


def decision_cycle(sof, speed, phase):
    return tb.strobe_after(sof, tb.DECISION_VALID[speed], speed, phase) + tb.DECISION_DELAY


def final_cycle(sof, speed, phase):
    return tb.strobe_after(sof, FINAL_VALID, speed, phase) + tb.DECISION_DELAY


def judged_cycle(sof, speed, phase):
    """The decision that the stop rule is judged against, the final one at 10G."""
    if speed == SPEED_10G:
        return final_cycle(sof, speed, phase)
    return decision_cycle(sof, speed, phase)


def end_cycle(sof, size, lane, speed, phase):
    """Strobe of the word that holds the frame's /T/."""
    word = ((8 if lane == 8 else 0) + 8 + size) // 16
    return tb.strobe_after(sof, word, speed, phase) if word else sof


def group_address(ingress, shape):
    return GROUP_BASE + ingress * 16 + MULTICAST_SHAPES.index(shape)


def group_map(stimulus, shape, idle, busy):
    if shape in ("multicast 1+1", "short multicast"):
        return (1 << idle) | (1 << busy[0])
    if shape == "multicast 1+2":
        return (1 << idle) | (1 << busy[0]) | (1 << busy[1])
    return (1 << idle) | stimulus.cpu_port_map()


def trial_frame(speed, shape, size, index):
    ingress, idle, busy = GROUPS[speed]
    sa = source(ingress, index % 256)
    if shape in ("unicast idle", "short unicast"):
        return packets.test_frame(station(idle), sa, size, index)
    if shape == "unicast busy":
        return packets.test_frame(station(busy[0]), sa, size, index)
    if shape in ("vlan drop", "short vlan drop"):
        return packets.test_frame(station(idle), sa, size, index, vid=VLAN_OUT)
    return packets.multicast_frame(group_address(ingress, shape), sa, size, index)


def trial_list(speed, rng):
    """(shape, size, lane, offsets from D or from /T/) of one ingress and one mode."""
    trials = []
    for shape in LONG_SHAPES:
        offsets = [("decision", offset) for offset in DECISION_OFFSETS]
        if speed == SPEED_10G:
            offsets += [("final", offset) for offset in DECISION_OFFSETS]
        for offset in offsets:
            trials.append((shape, rng.randint(*LONG_SIZES[speed]), rng.choice((0, 8)), offset))
    for shape in SHORT_SHAPES:
        offsets = [("end", offset) for offset in END_OFFSETS]
        if speed == SPEED_25G:
            offsets += [("decision", offset) for offset in DECISION_OFFSETS]
        for offset in offsets:
            size = rng.randint(*SHORT_SIZES)
            lane = rng.choice((0, 8))
            if offset[0] == "decision":
                # A 64-byte frame from lane 0 has its /T/ at the pins one or two cycles before D
                size = SHORT_SIZES[0]
                lane = 0
            trials.append((shape, size, lane, offset))
    rng.shuffle(trials)
    return trials


def stop_cycle(speed, phase, sof, size, lane, offset):
    kind, value = offset
    if kind == "decision":
        return decision_cycle(sof, speed, phase) + value
    if kind == "final":
        return final_cycle(sof, speed, phase) + value
    return end_cycle(sof, size, lane, speed, phase) + value


def read_round(stimulus, cycle):
    first = True
    for speed in GROUPS:
        ingress = GROUPS[speed][0]
        for name in COUNTERS_READ:
            address = reg.counter_reg(ingress, name)
            stimulus.read(address, cycle=cycle - RESET_CYCLES if first else 0, check=False)
            stimulus.read(address + 4, check=False)
            first = False


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("stop_decision_sweep", NUM_PORTS, seed, speeds)
    phases = {}
    for port in range(NUM_PORTS):
        phases[port] = rng.randrange(tb.PATTERN_PERIOD)
        stimulus.set_speed(port, stimulus.pcs[port]["speed"], rx_phase=phases[port],
                           tx_phase=rng.randrange(tb.PATTERN_PERIOD))
    stimulus.notes.update(stop_rule=True, strict_restart=True)
    configure(stimulus)
    for port in range(NUM_PORTS):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    members = ((1 << NUM_PORTS) - 1) & ~sum(1 << GROUPS[speed][0] for speed in GROUPS)
    stimulus.vlan_write(VLAN_OUT, members | stimulus.cpu_port_map(), 0)
    for speed, (ingress, idle, busy) in GROUPS.items():
        for shape in MULTICAST_SHAPES:
            stimulus.mc_insert(1, group_address(ingress, shape),
                               group_map(stimulus, shape, idle, busy))

    trials = []
    start = TRAFFIC_START
    index = 0
    round_index = 0
    for mode in MODES:
        if mode == "store":
            # Both ingresses to store-and-forward, committed well before the next round
            for speed, (ingress, _, _) in GROUPS.items():
                stimulus.write(reg.port_reg(ingress, reg.PORT_CFG), speed,
                               cycle=start - RESET_CYCLES)
            stimulus.write(reg.COMMIT, 1)
            start += MODE_GAP
        lists = {speed: trial_list(speed, rng) for speed in GROUPS}
        rounds = max(len(entries) for entries in lists.values())
        for number in range(rounds):
            base = start + number * ROUND
            for speed, (ingress, idle, busy) in GROUPS.items():
                if number >= len(lists[speed]):
                    continue
                shape, size, lane, offset = lists[speed][number]
                tag = len(stimulus.frames) + len(stimulus.injects)
                blocker = packets.test_frame(station(busy[0]), source(NUM_PORTS, tag % 256),
                                             BLOCKER_SIZE[speed], tag)
                stimulus.inject(base + BLOCKER_AT[speed] - RESET_CYCLES,
                                (1 << busy[0]) | (1 << busy[1]), blocker)
                phase = phases[ingress]
                sof = tb.first_strobe(base + FRAME_AT[speed], speed, phase)
                ident = stimulus.frame(ingress, sof - RESET_CYCLES,
                                       trial_frame(speed, shape, size, index),
                                       lane=lane)
                stop = stop_cycle(speed, phase, sof, size, lane, offset)
                kind = rng.choice(sorted(STOPS))
                control = reg.port_reg(ingress, reg.PORT_CTRL)
                stimulus.write(control, STOPS[kind], cycle=stop - IN_FORCE - RESET_CYCLES)
                stimulus.write(control, 0x1,
                               cycle=stop - IN_FORCE + STOP_LENGTH - RESET_CYCLES)
                trials.append({"ident": ident, "speed": speed, "mode": mode, "shape": shape,
                               "size": size, "lane": lane, "aim": list(offset), "kind": kind,
                               "round": round_index, "until": base + 2 * ROUND})
                index += 1
            read_round(stimulus, base + READ_AT)
            round_index += 1
        start += rounds * ROUND

    # Counters that no trial may move, once everything has drained
    first = True
    for port in range(NUM_PORTS + 1):
        for name in FINAL_COUNTERS:
            address = reg.counter_reg(port, name)
            stimulus.read(address, cycle=start + 600 - RESET_CYCLES if first else 0, check=False)
            stimulus.read(address + 4, check=False)
            first = False
        if port < NUM_PORTS:
            stimulus.read(drop_stopped_reg(port), check=False)
            stimulus.read(drop_stopped_reg(port) + 4, check=False)
    stimulus.notes["trials"] = trials
    stimulus.notes["max_cycles"] = start + 3000
    return stimulus


def counter_series(log):
    """{(port, counter): [value of each read, in order]}"""
    series = {}
    for port, number, value in counter_reads(log):
        name = "drop_stopped" if number == DROP_STOPPED else reg.COUNTERS[number]
        series.setdefault((port, name), []).append(value)
    return series


def stop_writes(log):
    """{port: [cycle from which each stop is in force]} from the write cycles of PORT_CTRL."""
    stops = {}
    for (_, _, address, data, _), taken in zip(log.writes, log.write_taken):
        if not reg.PORT_BASE <= address < reg.CNT_BASE or taken is None:
            continue
        port, offset = divmod(address - reg.PORT_BASE, reg.PORT_STRIDE)
        if offset == reg.PORT_CTRL and data != 0x1:
            stops.setdefault(port, []).append(taken + IN_FORCE)
    return stops


def cpu_deliveries(log):
    """(first cycle, frame bytes) of every frame on m_axis."""
    frames = []
    for beats in log.cpu_frames():
        if len(beats) < 2 or not beats[-1][3]:
            continue
        data = b""
        for _, tdata, keep, _ in beats[1:]:
            raw = tdata.to_bytes(16, "little")
            data += bytes(raw[lane] for lane in range(16) if (keep >> lane) & 1)
        frames.append((beats[0][0], data))
    return frames


def window_name(speed, relative):
    name = "the final decision" if speed == SPEED_10G else "D"
    if relative < 0:
        return f"before {name}"
    if relative == 0:
        return f"at {name}"
    return f"after {name}"


def check(tally, expected, log, matcher, scenario):
    """Per trial, from the model's decision and the stop rules of the interface."""
    series = counter_series(log)
    stops = stop_writes(log)
    deliveries = cpu_deliveries(log)
    reached = {}
    failing = {}
    blocker_prefix = packets.mac_bytes(source(NUM_PORTS))[:5]
    for trial in scenario["notes"]["trials"]:
        ident = trial["ident"]
        speed = trial["speed"]
        ingress, idle, busy = GROUPS[speed]
        if ident not in log.rx:
            tally.check("received", False, f"frame {ident} never reached port {ingress}")
            continue
        _, sof, _ = log.rx[ident]
        eof = log.rx_end.get(ident, sof)
        phase = scenario["pcs"][str(ingress)]["rx_phase"]
        decided = decision_cycle(sof, speed, phase)
        judged = judged_cycle(sof, speed, phase)
        after = [cycle for cycle in stops.get(ingress, []) if sof < cycle <= sof + ROUND // 2]
        if not after:
            tally.check("stop", False, f"frame {ident}: no stop of port {ingress} after its /S/")
            continue
        stop = min(after)
        early = stop - decided
        relative = stop - judged
        kind, value = trial["aim"]
        aimed = stop_cycle(speed, phase, sof, trial["size"], trial["lane"], (kind, value))
        tally.check("aim", aimed == stop, f"frame {ident}: stop in force at {stop}, aimed at "
                    f"{aimed} ({kind} {value:+d})")

        result = expected.results.get(ident, {})
        decision = result.get("decision")
        if result.get("ignored") or decision is None:
            tally.check("model", False, f"frame {ident}: the model takes it as ignored")
            continue
        copies = {port for port in range(NUM_PORTS) if (decision["map"] >> port) & 1}
        cpu_copy = (decision["map"] >> NUM_PORTS) & 1
        vlan = int(decision["drop"] == "vlan")
        owed = len(copies) + cpu_copy
        fast = {copy.egress for copy in result.get("copies", []) if copy.fast}
        cut = sof < stop <= eof
        tally.check("model", (result.get("error") == "code") == cut,
                    f"frame {ident}: model verdict {result.get('error')}, /S/ {sof}, /T/ {eof}, "
                    f"stop {stop}")

        # Outcome at the pins
        sa = bytes.fromhex(expected.frames[ident]["data"])[6:12]
        captures = [frame for frame in log.tx if frame.data[6:12] == sa
                    and sof <= frame.cycle < trial["until"]]
        whole = {}
        stomped = {}
        for frame in captures:
            target = stomped if frame.error or frame.broken else whole
            target[frame.port] = target.get(frame.port, 0) + 1
        delivered = sum(1 for cycle, data in deliveries
                        if data[6:12] == sa and sof <= cycle < trial["until"])
        deltas = {}
        for name in COUNTERS_READ:
            values = series.get((ingress, name), [])
            number = trial["round"]
            if number >= len(values):
                deltas[name] = None
                continue
            deltas[name] = values[number] - (values[number - 1] if number else 0)
        if None in deltas.values():
            tally.check("count", False, f"frame {ident}: counters of port {ingress} not read "
                        "after its round")
            continue
        disabled = deltas["drop_disabled"]
        sent = sum(whole.values()) + delivered

        window = window_name(speed, relative)
        ending = "frame cut" if cut else "frame ended before the stop"
        final = f", final {judged}" if speed == SPEED_10G else ""
        label = (f"{SPEED_NAMES[speed]} {trial['mode']} {trial['shape']}, {trial['size']} bytes "
                 f"lane {trial['lane']}, frame {ident}: /S/ {sof}, D {decided}{final}, /T/ {eof}, "
                 f"{trial['kind']} in force at D{early:+d} ({window}, {ending}); model copies "
                 f"{sorted(copies)}{' and CPU' if cpu_copy else ''}, fast {sorted(fast)}, "
                 f"vlan drop {vlan}; seen whole {whole}, stomped {stomped}, CPU {delivered}, "
                 f"drop_disabled +{disabled}, drop_code +{deltas['drop_code']}, drop_vlan "
                 f"+{deltas['drop_vlan']}")
        problems = []
        extra = (set(whole) | set(stomped)) - copies
        if extra:
            problems.append(f"copies on ports {sorted(extra)} outside the decision")
        if any(count > 1 for count in list(whole.values()) + list(stomped.values())):
            problems.append("a copy left twice")
        if delivered > cpu_copy:
            problems.append("more CPU copies than decided")

        # Outcomes that the rules allow, each a list of problems
        none = []
        if speed == SPEED_10G:
            # Only the copies that the early decision launched at D may leave, stomped, and a
            # stop at D itself launches all of them or none
            launched = fast if early > 0 or (early == 0 and stomped) else set()
            if sent or disabled or deltas["drop_vlan"] or set(stomped) != launched:
                none.append("a frame stopped before its final decision has only the "
                            f"copies launched at D stomped ({sorted(launched)}), no other "
                            "copy, and counts only CNT_DROP_CODE")
        elif sent or stomped or disabled or deltas["drop_vlan"]:
            none.append("a frame stopped before its decision has no copy and counts only "
                        "CNT_DROP_CODE")
        decided_before = []
        if cut:
            if sum(stomped.values()) + disabled != owed or sent:
                decided_before.append(f"{owed} copies owed, each stomped or counted once as "
                                      "CNT_DROP_DISABLED")
            if trial["mode"] == "store" and stomped:
                decided_before.append("a stored copy of a frame cut by the stop left")
            if any(port not in stomped for port in fast):
                decided_before.append("a fast-path copy did not leave stomped")
        else:
            if sent + disabled != owed or stomped:
                decided_before.append(f"{owed} copies owed, each sent whole or counted once as "
                                      "CNT_DROP_DISABLED")
            if early > 0 and any(port not in whole for port in fast):
                decided_before.append("a fast-path copy granted before the stop did not leave "
                                      "whole")
        if deltas["drop_vlan"] != vlan:
            decided_before.append(f"CNT_DROP_VLAN +{deltas['drop_vlan']}, the decision's {vlan}")

        if cut:
            if deltas["drop_code"] != 1:
                problems.append("a frame cut by the stop counts once as CNT_DROP_CODE")
            allowed = ([none] if relative <= 0 else []) + ([decided_before] if relative >= 0
                                                           else [])
        else:
            if deltas["drop_code"]:
                problems.append("a frame that ended before the stop counts no CNT_DROP_CODE")
            # A frame decided while its port is stopped has no copy granted before the stop
            if relative < 0 and sent:
                decided_before.append("a copy left of a frame decided while its port was "
                                      "stopped")
            allowed = [decided_before]
        if not any(not outcome for outcome in allowed):
            problems.append(" or ".join("; ".join(outcome) for outcome in allowed))
        tally.check("outcome", not problems, f"{label}: {'; '.join(problems)}")
        key = (SPEED_NAMES[speed], trial["mode"], trial["shape"], "cut" if cut else "ended")
        reached.setdefault(key, set()).add(relative)
        if problems:
            failing.setdefault(key, set()).add(relative)

        # The shape: the blocker fills the busy egress at D - 2, and the model agrees on the path
        if trial["mode"] == "cut" and copies and not vlan:
            wanted = {idle} & copies
            tally.check("shape", fast == wanted, f"{label}: the model takes {sorted(fast)} on "
                        f"the fast path, the shape {sorted(wanted)}")
        if busy[0] in copies:
            blockers = [frame for frame in log.tx if frame.port == busy[0]
                        and frame.data[6:11] == blocker_prefix and frame.cycle <= decided - 2
                        and frame.cycle + len(frame.data) / tb.bytes_per_cycle(speed)
                        >= decided + 2]
            tally.check("shape", bool(blockers), f"{label}: no CPU frame on port {busy[0]} "
                        "across D")

    for key in sorted(reached):
        name = "final" if key[0] == "10G" else "D"
        print(f"{' '.join(key)}: stops at {name}{min(reached[key]):+d} to "
              f"{name}{max(reached[key]):+d}, failing at {sorted(failing.get(key, ()))}")
    for speed in GROUPS:
        for mode in MODES:
            for shape in LONG_SHAPES + SHORT_SHAPES:
                found = [key for key in reached if key[:3] == (SPEED_NAMES[speed], mode, shape)]
                tally.check("exercised", bool(found), f"{SPEED_NAMES[speed]} {mode} {shape}: "
                            "no trial reached")
            for shape in SHORT_SHAPES:
                ended = reached.get(("25G", mode, shape, "ended"), set())
                tally.check("exercised", speed == SPEED_10G or min(ended, default=1) <= 0,
                            f"25G {mode} {shape}: no frame that ended good before a stop in "
                            "force at or before its decision")

    # Counters that the sweep must never move
    for port in range(NUM_PORTS + 1):
        names = FINAL_COUNTERS + (("drop_stopped",) if port < NUM_PORTS else ())
        for name in names:
            values = series.get((port, name))
            tally.check("count", values == [0], f"port {port} {name} reads {values}")
