"""40-byte runts through the 25G fast path with the receive phase moved against every transmit
phase.

Each of the eight ports sends to the next one round the ring, and each runs its receive valid at
its own phase, so the runts reach the egress at eight phases of the receive pattern against the
transmit strobes. Every ingress sends a runt in both lanes at each transmit phase that its
receive valid reaches (20 of the 33), with a bad FCS, so each one is a fast-path copy that must leave whole and stomped on its launch
cycle: 36 bytes, the inverted FCS, /E/ and /T/. A good 64-byte frame follows each runt once the
egress is idle again and must leave on the model's cycle. This case and its three siblings
(runt_rx_phases_25g_b to _d) take the receive phases of RX_PHASE_GROUPS, which with the four of
runt_phases_25g cover all 33, and runt_phases_25g also sends the other kinds of runt.
"""

from common import COUNTERS, configure, new_case, source, station
from model import packets
from model import timebase as tb
from model.stimulus import RESET_CYCLES
from runt_phases_25g import GOOD, LANES, RUNT, TX_PHASE, follower_sof, runt

PORTS = 8
# Receive phases of each case, one a port; with runt_phases_25g's 0, 1, 5 and 12 they cover
# every phase
RX_PHASE_GROUPS = {
    "runt_rx_phases_25g": (3, 7, 10, 16, 20, 24, 27, 30),
    "runt_rx_phases_25g_b": (2, 4, 6, 8, 9, 11, 13, 14),
    "runt_rx_phases_25g_c": (15, 17, 18, 19, 21, 22, 23, 25),
    "runt_rx_phases_25g_d": (26, 28, 29, 31, 32, 0, 1, 5),
}
VLAN_BASE = 500
TRAFFIC_START = 9000
IDLE_AFTER = 50


def reachable(rx_phase):
    """Transmit phases at which a SOF can fall with this receive phase."""
    return {(cycle + TX_PHASE) % tb.PATTERN_PERIOD for cycle in range(tb.PATTERN_PERIOD)
            if tb.pattern_valid(cycle, tb.SPEED_25G, rx_phase)}


def build(seed, name="runt_rx_phases_25g"):
    rx_phases = RX_PHASE_GROUPS[name]
    stimulus, rng = new_case(name, PORTS, seed)
    pairs = [(port, (port + 1) % PORTS) for port in range(PORTS)]
    for port in range(PORTS):
        stimulus.set_speed(port, tb.SPEED_25G, rx_phase=rx_phases[port], tx_phase=TX_PHASE)
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress, _ in pairs}
    configure(stimulus, per_port=per_port)
    for ingress, egress in pairs:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)

    tag = 0
    last = 0
    sent = {}
    for ingress, egress in pairs:
        trials = [(phase, lane) for phase in sorted(reachable(rx_phases[ingress]))
                  for lane in LANES]
        rng.shuffle(trials)
        cycle = TRAFFIC_START + RESET_CYCLES
        for phase, lane in trials:
            # The next SOF at this transmit phase in which the receive valid is high
            cycle += ((phase - TX_PHASE) - cycle) % tb.PATTERN_PERIOD
            ident = stimulus.frame(ingress, cycle - RESET_CYCLES,
                                   runt(ingress, egress, tag, "fcs"), lane=lane, fcs=False)
            sent[ident] = "fcs"
            tag += 1
            follow = follower_sof(cycle, lane, rx_phases[ingress])
            data = packets.test_frame(station(egress), source(ingress), GOOD, tag)
            stimulus.frame(ingress, follow - RESET_CYCLES, data, lane=rng.choice(LANES))
            tag += 1
            cycle = follow + IDLE_AFTER
        last = max(last, cycle)
    stimulus.notes["runts"] = sent
    stimulus.notes["rx_phases"] = list(rx_phases)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=last + 2000)
    stimulus.drain = 4000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each runt left whole and stomped on its launch cycle at every transmit phase and lane of
    each receive phase, and the good frame behind it left on the model's cycle."""
    kinds = {int(ident): kind for ident, kind in scenario["notes"]["runts"].items()}
    tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    rx_phase = {int(port): pcs["rx_phase"] for port, pcs in scenario["pcs"].items()}
    sent = {copy.frame_id: (copy, frame) for copy, frame in matcher.matched}
    covered = {}
    for ident in sorted(kinds):
        if ident not in log.rx:
            continue
        port, sof, lane = log.rx[ident]
        copy, frame = sent.get(ident, (None, None))
        ok = (copy is not None and copy.fixed_cycle == frame.cycle and frame.error
              and len(frame.data) == RUNT)
        if ok:
            phase = (sof + tx_phase[copy.egress]) % tb.PATTERN_PERIOD
            covered.setdefault((rx_phase[port], lane), set()).add(phase)
        tally.check("runt", ok, f"runt {ident} (port {port}, receive phase {rx_phase[port]}, "
                    f"lane {lane}, SOF {sof}) did not leave whole and stomped on its launch "
                    "cycle: " + ("no matching copy" if copy is None else
                                 f"/S/ at {frame.cycle} against {copy.fixed_cycle}, "
                                 f"{len(frame.data)} bytes, error {frame.error}"))
        copy, frame = sent.get(ident + 1, (None, None))
        tally.check("runt-follower", copy is not None and copy.fixed_cycle is not None
                    and frame.cycle == copy.fixed_cycle and not frame.error,
                    f"frame {ident + 1} behind runt {ident}: "
                    + ("no matching copy" if copy is None else
                       f"/S/ at {frame.cycle}, model {copy.fixed_cycle}"))
    rx_phases = scenario["notes"]["rx_phases"]
    for phase in rx_phases:
        for lane in LANES:
            missing = sorted(reachable(phase) - covered.get((phase, lane), set()))
            tally.check("runt-phases", not missing, f"receive phase {phase} lane {lane}: no runt "
                        f"left right at transmit phases {missing}")
    print(f"runts sent whole and stomped on the launch cycle: "
          f"{sum(len(phases) for phases in covered.values())} of "
          f"{sum(len(reachable(phase)) for phase in rx_phases) * len(LANES)} receive phase, lane "
          "and transmit "
          "phase cells")
