"""Frames of a VLAN that leaves out their port, cut by a stop of the port before their decision.

A frame in progress when its port stops counts once, as CNT_DROP_CODE, even where its VLAN
would have dropped it. The stop falls from cycle -1 to 7 of the frame, by disable and by soft
reset, first for a frame tagged with a VLAN that leaves out the port and then for one tagged
with a VLAN that holds it while the port VID does not. A frame whose stop comes first is
ignored and counted nowhere, and CNT_DROP_VLAN counts at the decision, so a stop in the
decision cycle itself may go either way.
"""

from common import configure, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb

PORT = 1
OUTSIDE_VLAN = 20
SIZE = 300
# Cycles from the write's issue to the cycle in which the stop is in force
STOP_LEAD = 2
OFFSETS = range(0, 8)
REPEATS = 2
RESTART_AFTER = 80
# Counters are read after each frame, well past the 64 cycles after its end that a read needs
COUNT_AT = 170
SPACING = 220
GOOD_FRAMES = 3
READ_COUNTERS = ("rx_frames", "drop_code", "drop_vlan")


def sweep(stimulus, rng, cycle, vid, offsets, tag):
    control = reg.port_reg(PORT, reg.PORT_CTRL)
    for mode in (0x0, 0x3):
        for offset in offsets:
            for _ in range(REPEATS):
                data = packets.test_frame(station(2), source(PORT), SIZE, tag, vid=vid)
                stimulus.frame(PORT, cycle, data, lane=0)
                stimulus.write(control, mode, cycle=cycle + offset - STOP_LEAD)
                stimulus.write(control, 0x1, cycle=cycle + RESTART_AFTER)
                stimulus.read_counters([PORT], ("drop_code", "drop_vlan"), cycle=cycle + COUNT_AT)
                tag += 1
                cycle += SPACING
    # Frames that no stop cuts
    for _ in range(GOOD_FRAMES):
        data = packets.test_frame(station(2), source(PORT), SIZE, tag, vid=vid)
        stimulus.frame(PORT, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += SPACING
    return cycle, tag


def build(seed):
    stimulus, rng = new_case("rx_stop_vlan_count", 4, seed)
    stimulus.notes.update(stop_rule=True, strict_restart=True)
    configure(stimulus)
    everyone_else = ((1 << (stimulus.num_ports + 1)) - 1) & ~(1 << PORT)
    stimulus.vlan_write(OUTSIDE_VLAN, everyone_else, 0)
    stimulus.go()

    # Tagged with a VLAN that leaves the port out
    cycle, tag = sweep(stimulus, rng, 100, OUTSIDE_VLAN, OFFSETS, 0)

    # Tagged with VLAN 1, which holds the port, while the port VID is one that does not
    stimulus.write(reg.port_reg(PORT, reg.PORT_VID), OUTSIDE_VLAN, cycle=cycle)
    stimulus.commit()
    stimulus.go()
    cycle, tag = sweep(stimulus, rng, 100, 1, range(0, 5), tag)

    stimulus.read_counters([PORT], READ_COUNTERS, cycle=cycle + 400)
    stimulus.notes["max_cycles"] = 200_000
    return stimulus


def vlan_drops(expected, log, scenario):
    """(sof, stop cycle after /S/ or None, counts for certain, may count) of every frame of the
    port that its VLAN drops. The drop counts at the decision, which a stop before it
    forestalls."""
    phase = scenario["pcs"][str(PORT)]["rx_phase"]
    speed = scenario["pcs"][str(PORT)]["speed"]
    drops = []
    for ident, result in expected.results.items():
        if ident not in log.rx or log.rx[ident][0] != PORT or result.get("ignored"):
            continue
        if result["decision"]["drop"] != "vlan":
            continue
        _, sof, _ = log.rx[ident]
        end = log.rx_end.get(ident, sof)
        decided = tb.strobe_after(sof, tb.DECISION_VALID[speed], speed, phase) + tb.DECISION_DELAY
        stops = [start for port, start, _ in expected.stopped if port == PORT
                 and sof < start <= end]
        stop = min(stops) if stops else None
        drops.append((end, None if stop is None else stop - sof,
                      stop is None or stop > decided, stop == decided))
    return drops


def check(tally, expected, log, matcher, scenario):
    """Each read of CNT_DROP_VLAN against the model's frames that their VLAN dropped, and the
    stop cycles reached, as cycles after each frame's /S/."""
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    drops = vlan_drops(expected, log, scenario)
    frames = sorted((sof, ident) for ident, (port, sof, _) in log.rx.items() if port == PORT)
    seen = 0
    before = (0, 0, 0)
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        if reg.COUNTERS[offset // 8] != "drop_vlan":
            continue
        seen += 1
        issue, value = low[0], low[3] | (high[3] << 32)
        ended = [drop for drop in drops if drop[0] < issue]
        wanted = sum(1 for drop in ended if drop[2])
        either = sum(1 for drop in ended if drop[3])
        # Each read is judged on the frames since the read before, so a miscount shows once
        ok = wanted - before[1] <= value - before[0] <= wanted - before[1] + either - before[2]
        # The frame just before the read, for the report
        last = [ident for sof, ident in frames if sof < issue]
        detail = "no frame"
        if last:
            sof = log.rx[last[-1]][1]
            stops = [start - sof for port, start, _ in expected.stopped
                     if port == PORT and sof - 2 <= start <= sof + 40]
            vid = expected.results.get(last[-1], {}).get("decision", {}).get("vid")
            detail = (f"frame {last[-1]} (VID {vid}, /S/ at {sof}, "
                      + (f"stop in force at its cycle {stops[0]})" if stops else "no stop)"))
        tally.check("counter", ok, f"port {PORT} drop_vlan reads {value} at {issue} (up "
                    f"{value - before[0]}), expected"
                    + f" (up {wanted - before[1]}"
                    + (f" to {wanted + either - before[1] - before[2]}" if either else "")
                    + f") after {detail}: a frame cut by its port's "
                    "stop before its decision counts only as a code error")
        before = (value, wanted, either)
    tally.check("counter", seen > 0, "CNT_DROP_VLAN not read")
    cut = {}

    # Cycle of each stop after the /S/ of the frame it meets
    stops = []
    for _, done, address, data, _ in log.writes:
        if address == reg.port_reg(PORT, reg.PORT_CTRL) and (data & 2 or not data & 1):
            stops.append((done, "soft reset" if data & 2 else "disable"))
    for done, mode in stops:
        sofs = [sof for ident, (port, sof, _) in log.rx.items() if port == PORT and sof <= done]
        if sofs:
            if done - max(sofs) < 20:
                cut.setdefault(mode, set()).add(done - max(sofs))
    for mode in ("disable", "soft reset"):
        reached = cut.get(mode, set())
        missing = sorted(set(range(1, 7)) - reached)
        print(f"{mode}: stops in force at cycles {sorted(reached)} of their frames")
        tally.check("exercised", not missing, f"no {mode} in force at cycles {missing} of a "
                    "frame")
