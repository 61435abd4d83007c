"""Frames that a port stop cuts before their forwarding decision count as code errors alone.

VLAN 20 has every port but ports 1 and 3, and both have PORT_VID 20. Port 1 receives 300-byte
frames tagged VID 20. Port 3 receives frames tagged VID 1, which has every port, to its own
station, so a frame of port 3 cut before its tag arrived would be decided as untagged, in VLAN 20.
Either way no frame has a copy, whatever bytes a stop leaves of it. Each port is disabled or
soft-reset so that the stop is in force 1 to 6 cycles (port 3: 1 or 2 cycles) after the frame's
/S/, and restarted either long after the decision or 3 cycles after the stop, still before it.
Every cut frame must count once in CNT_DROP_CODE and never in CNT_DROP_VLAN. Frames sent while no
stop is near count as usual, so that CNT_DROP_VLAN of port 1 must still move.
"""

from common import COUNTERS, SPEED_25G, configure, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import RESET_CYCLES

VLAN = 20
MEMBERS = (0, 2)
# Port, offsets of the stop after /S/, the VID of its frames and their station
PLANS = ((1, range(1, 7), VLAN, 0), (3, range(1, 3), 1, 3))
SIZE = 300
STOPS = {"disable": 0x0, "soft": 0x3}
# Restart long after the decision, or three cycles after the stop
LENGTHS = (80, 3)
IN_FORCE = 2
ROUND_CYCLES = 400
# Cycles count from the end of the block reset, so that the receive strobes are known
TRAFFIC_START = 9000
PLAIN_FRAMES = 3
DECISION_LATEST = 10


def build(seed):
    stimulus, rng = new_case("stop_before_decision", 4, seed)
    stimulus.notes["stop_rule"] = True
    configure(stimulus, per_port={port: {"vid": VLAN} for port, _, _, _ in PLANS})
    members = sum(1 << port for port in MEMBERS) | stimulus.cpu_port_map()
    stimulus.vlan_write(VLAN, members, 0)
    stimulus.uc_insert(VLAN, packets.mac_bytes(station(0)), 0)
    stimulus.uc_insert(1, packets.mac_bytes(station(3)), 3)

    tag = 0
    cycle = TRAFFIC_START
    cut = []
    for port, offsets, vid, target in PLANS:
        control = reg.port_reg(port, reg.PORT_CTRL)
        trials = [(offset, kind, length) for offset in offsets for kind in STOPS
                  for length in LENGTHS]
        rng.shuffle(trials)
        for offset, kind, length in trials:
            sof = tb.first_strobe(cycle, SPEED_25G)
            data = packets.test_frame(station(target), source(port), SIZE, tag, vid=vid)
            ident = stimulus.frame(port, sof - RESET_CYCLES, data, lane=rng.choice((0, 8)))
            tag += 1
            stop = sof + offset - IN_FORCE - RESET_CYCLES
            stimulus.write(control, STOPS[kind], cycle=stop)
            stimulus.write(control, 0x1, cycle=stop + length)
            cut.append(ident)
            cycle += ROUND_CYCLES + rng.randrange(33)
        for _ in range(PLAIN_FRAMES):
            data = packets.test_frame(station(target), source(port), SIZE, tag, vid=vid)
            stimulus.frame(port, cycle - RESET_CYCLES, data)
            tag += 1
            cycle += ROUND_CYCLES
    stimulus.notes["cut"] = cut
    stimulus.read_counters([port for port, _, _, _ in PLANS], COUNTERS + ("drop_vlan",),
                           cycle=cycle + 1000 - RESET_CYCLES)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each cut frame was stopped before its decision, and CNT_DROP_VLAN counts only the
    frames that no stop cut."""
    stops = {}
    for (_, _, address, data, _), taken in zip(log.writes, log.write_taken):
        if reg.PORT_BASE <= address < reg.CNT_BASE and taken is not None:
            port, offset = divmod(address - reg.PORT_BASE, reg.PORT_STRIDE)
            if offset == reg.PORT_CTRL and data != 0x1:
                stops.setdefault(port, []).append(taken + IN_FORCE)
    for ident in scenario["notes"]["cut"]:
        if ident not in log.rx:
            tally.check("stop-offset", False, f"frame {ident} not received")
            continue
        port, sof, _ = log.rx[ident]
        after = [stop - sof for stop in stops.get(port, []) if stop > sof]
        offset = min(after) if after else None
        tally.check("stop-offset", offset is not None and 1 <= offset < DECISION_LATEST - 3,
                    f"frame {ident} on port {port}: stop in force {offset} cycles after /S/")
        result = expected.results.get(ident, {})
        tally.check("stop-offset", result.get("error") == "code",
                    f"frame {ident} on port {port}: model verdict {result.get('error')}")

    wanted = {}
    for ident, (port, _, _) in log.rx.items():
        result = expected.results.get(ident, {})
        if result.get("ignored") or result.get("error") is not None:
            continue
        if result.get("decision", {}).get("drop"):
            wanted[port] = wanted.get(port, 0) + 1
    values = {}
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        values[(port, reg.COUNTERS[offset // 8])] = low[3] | (high[3] << 32)
    for port, _, _, _ in PLANS:
        value = values.get((port, "drop_vlan"))
        tally.check("drop-vlan", value == wanted.get(port, 0),
                    f"port {port} drop_vlan reads {value}, expected {wanted.get(port, 0)}")
    tally.check("drop-vlan", wanted.get(1, 0) == PLAIN_FRAMES,
                f"port 1 has {wanted.get(1, 0)} frames that count in drop_vlan, "
                f"expected {PLAIN_FRAMES}")
