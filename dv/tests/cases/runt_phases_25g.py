"""40-byte runts through the 25G fast path at every phase of the egress strobes, each followed
by a good 64-byte frame as soon as the egress is idle again.

A runt is bad whatever its FCS, so every fast-path copy must leave whole and stomped: its 36
bytes, the inverted FCS, /E/ and /T/. A runt with a code error inside leaves the same way with
the bad byte in place. The good frame behind it must take the fast path and leave on the
model's cycle.
"""

from common import COUNTERS, configure, new_case, source, station
from model import ethernet as eth
from model import packets
from model import timebase as tb
from model.stimulus import RESET_CYCLES

RUNT = 40
GOOD = 64
LANES = (0, 8)
# Runt kinds: a good FCS, a bad FCS, and a code error in the middle of the bytes
KINDS = ("runt", "fcs", "code")
CODE_AT = 20
# Each ingress feeds one egress alone in a VLAN, at receive phases that cover every cycle
PAIRS = ((0, 1), (2, 3), (4, 5), (6, 7))
RX_PHASE = {0: 0, 2: 1, 4: 5, 6: 12}
TX_PHASE = 7
VLAN_BASE = 400
TRAFFIC_START = 9000
IDLE_AFTER = 50
# Bytes of a runt on the receive wire from /S/ to /T/, and the usual gap after it
RUNT_WIRE = 8 + RUNT + 1
RX_GAP = 12


def runt(ingress, egress, tag, kind):
    body = packets.test_frame(station(egress), source(ingress), GOOD, tag)[:RUNT - 4]
    raw = bytearray(eth.with_fcs(body))
    if kind == "fcs":
        raw[-2] ^= 0x24
    return bytes(raw)


def follower_sof(sof, lane, rx_phase):
    """First SOF after a runt in which the model finds the egress idle at the decision.

    The runt leaves at the first strobe at or after SOF + 15 in lane 8, and its /T/ is in lane
    9 of the third word after /S/. The egress is idle at a decision two cycles after the strobe
    that takes that word.
    """
    departure = tb.first_strobe(sof + tb.L_LAUNCH[tb.SPEED_25G], tb.SPEED_25G, TX_PHASE)
    tail = tb.strobe_after(departure, (16 + RUNT) // 16, tb.SPEED_25G, TX_PHASE)
    earliest = sof + (lane + RUNT_WIRE + RX_GAP) // 16
    cycle = earliest
    while True:
        start = tb.first_strobe(cycle, tb.SPEED_25G, rx_phase)
        decided = tb.strobe_after(start, tb.DECISION_VALID[tb.SPEED_25G], tb.SPEED_25G,
                                  rx_phase) + tb.DECISION_DELAY
        if decided >= tail + 2:
            return start
        cycle = start + 1


def build(seed):
    stimulus, rng = new_case("runt_phases_25g", 8, seed)
    for ingress, egress in PAIRS:
        stimulus.set_speed(ingress, tb.SPEED_25G, rx_phase=RX_PHASE[ingress], tx_phase=TX_PHASE)
        stimulus.set_speed(egress, tb.SPEED_25G, rx_phase=0, tx_phase=TX_PHASE)
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress, _ in PAIRS}
    configure(stimulus, per_port=per_port)
    for ingress, egress in PAIRS:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)

    # Every (phase, lane, kind) goes to one ingress whose receive valid is high at that SOF
    plan = {ingress: [] for ingress, _ in PAIRS}
    trials = [(phase, lane, kind) for phase in range(tb.PATTERN_PERIOD) for lane in LANES
              for kind in KINDS]
    for phase, lane, kind in trials:
        start = (phase - TX_PHASE) % tb.PATTERN_PERIOD
        able = [ingress for ingress, _ in PAIRS
                if tb.pattern_valid(start, tb.SPEED_25G, RX_PHASE[ingress])]
        plan[rng.choice(able)].append((start, lane, kind))

    tag = 0
    last = 0
    runts = {}
    for ingress, egress in PAIRS:
        entries = plan[ingress]
        rng.shuffle(entries)
        cycle = TRAFFIC_START + RESET_CYCLES
        for start, lane, kind in entries:
            cycle += (start - cycle) % tb.PATTERN_PERIOD
            code_error = CODE_AT if kind == "code" else -1
            ident = stimulus.frame(ingress, cycle - RESET_CYCLES,
                                   runt(ingress, egress, tag, kind), lane=lane, fcs=False,
                                   code_error=code_error)
            runts[ident] = kind
            tag += 1
            follow = follower_sof(cycle, lane, RX_PHASE[ingress])
            data = packets.test_frame(station(egress), source(ingress), GOOD, tag)
            stimulus.frame(ingress, follow - RESET_CYCLES, data, lane=rng.choice(LANES))
            tag += 1
            cycle = follow + IDLE_AFTER
        last = max(last, cycle)
    stimulus.notes["runts"] = runts
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=last + 2000)
    stimulus.drain = 4000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each runt left stomped with all its bytes on its launch cycle at every phase, lane and
    kind, and the good frame behind it took the fast path and left on the model's cycle."""
    runts = {int(ident): kind for ident, kind in scenario["notes"]["runts"].items()}
    tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    sent = {copy.frame_id: (copy, frame) for copy, frame in matcher.matched}
    covered = {}
    for ident, kind in sorted(runts.items()):
        if ident not in log.rx:
            continue
        _, sof, lane = log.rx[ident]
        copy, frame = sent.get(ident, (None, None))
        phase = None
        ok = (copy is not None and copy.fixed_cycle == frame.cycle and frame.error
              and len(frame.data) == RUNT)
        if copy is not None:
            phase = (sof + tx_phase[copy.egress]) % tb.PATTERN_PERIOD
        if ok:
            covered.setdefault((lane, kind), set()).add(phase)
        tally.check("runt", ok, f"runt {ident} ({kind}, lane {lane}, SOF {sof}) did not leave "
                    f"whole and stomped on its launch cycle: "
                    + ("no matching copy" if copy is None else
                       f"/S/ at {frame.cycle} against {copy.fixed_cycle}, "
                       f"{len(frame.data)} bytes, error {frame.error}"))
        follower = ident + 1
        copy, frame = sent.get(follower, (None, None))
        tally.check("runt-follower", copy is not None and copy.fixed_cycle is not None
                    and frame.cycle == copy.fixed_cycle and not frame.error,
                    f"frame {follower} behind runt {ident}: "
                    + ("no matching copy" if copy is None else
                       f"/S/ at {frame.cycle}, model {copy.fixed_cycle}"))
    for lane in LANES:
        for kind in KINDS:
            missing = sorted(set(range(tb.PATTERN_PERIOD)) - covered.get((lane, kind), set()))
            tally.check("runt-phases", not missing, f"lane {lane} {kind}: no runt left right at "
                        f"phases {missing}")
    print(f"runts sent whole and stomped on the launch cycle: "
          f"{sum(len(phases) for phases in covered.values())} phase, lane and kind cells")
