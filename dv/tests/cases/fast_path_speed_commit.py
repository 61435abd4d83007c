"""Two COMMITs close around a 10G frame's decision: the ingress rises to 25G by D - 2 and its
25G egress falls to 10G only in D - 1, so the copy is read from the buffer.

Every trial sends one 64-byte frame from 10G ingress 0 to egress 2, which runs at 25G. The
bus then takes, back to back, a COMMIT that raises port 0 (its shadow set was written before
the frame), a shadow write that lowers port 2 and a second COMMIT. The issue cycle of the
first COMMIT is swept around the frame's /S/, so that in some trials the second COMMIT is in
the committed set from exactly D - 1 while the first is from D - 2 or earlier. A quiet round
then puts both ports back. A trial whose first COMMIT is in force before the frame's SOF has
its frame received at 25G, which holds the port's frames off the fast path for 4,095 cycles,
so trials are spaced further apart than that.
"""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, new_case, source, station
from model import packets
from model import registers as reg
from model import speed as speed_rule
from model import timebase as tb

import speed_sweep

INGRESS = 0
EGRESS = 2
OFFSETS = range(-3, 3)
# A whole number of receive pattern periods, so that every trial of a lane meets the same
# phase and the offsets step the COMMIT one cycle at a time against the frame's /S/
SPACING = 128 * tb.PATTERN_PERIOD
QUIET = 200


def port_setting(stimulus, port, speed, cycle):
    stimulus.write(reg.port_reg(port, reg.PORT_CFG), speed | (1 << 1), cycle=cycle)


def build(seed, ports=8):
    speeds = {port: SPEED_25G for port in range(8)}
    speeds[INGRESS] = SPEED_10G
    stimulus, rng = new_case("fast_path_speed_commit", 8, seed, speeds)
    configure(stimulus, mtu=1518)
    stimulus.uc_insert(1, packets.mac_bytes(station(EGRESS)), EGRESS)
    stimulus.notes["speed_rule"] = True
    stimulus.go()

    tag = 0
    cycle = 200
    for lane in (0, 8):
        for offset in OFFSETS:
            data = packets.test_frame(station(EGRESS), source(INGRESS), 64, tag)
            stimulus.frame(INGRESS, cycle, data, lane=lane)
            tag += 1

            # Raise the ingress, lower the egress, back to back on the bus
            port_setting(stimulus, INGRESS, SPEED_25G, cycle - 40)
            first = cycle + offset
            stimulus.change_speed_at_gap(INGRESS, SPEED_25G, first - 1)
            stimulus.write(reg.COMMIT, 1, cycle=first)
            port_setting(stimulus, EGRESS, SPEED_10G, first)
            stimulus.write(reg.COMMIT, 1, cycle=first)
            # Armed once the first COMMIT is taken and before the second is
            stimulus.change_speed_at_gap(EGRESS, SPEED_10G, first + 3)

            # Both back, with no traffic
            back = cycle + SPACING - QUIET
            port_setting(stimulus, INGRESS, SPEED_10G, back)
            port_setting(stimulus, EGRESS, SPEED_25G, back)
            stimulus.change_speed_at_gap(INGRESS, SPEED_10G, back)
            stimulus.change_speed_at_gap(EGRESS, SPEED_25G, back)
            stimulus.write(reg.COMMIT, 1, cycle=back)
            cycle += SPACING
    stimulus.notes["trials"] = tag
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 200)
    return stimulus


def committed_at(changes, port, cycle, initial):
    speed = initial
    for change in changes:
        if change.port == port and change.committed <= cycle:
            speed = change.new
    return speed


def check(tally, expected, log, matcher, scenario):
    """Copies that the rule sends from the buffer keep their prefill, and the double-commit
    window was reached."""
    changes = speed_rule.speed_changes(expected, log)
    rx_phase = {int(port): pcs["rx_phase"] for port, pcs in scenario["pcs"].items()}
    window = 0
    kinds = {}
    for copy in expected.copies:
        if copy.ingress != INGRESS or copy.egress != EGRESS:
            continue
        decision = speed_rule.decision_cycle(copy, rx_phase.get(INGRESS, 0))
        ingress_then = committed_at(changes, INGRESS, decision - 2, SPEED_10G)
        egress_then = committed_at(changes, EGRESS, decision - 2, SPEED_25G)
        egress_last = committed_at(changes, EGRESS, decision - 1, SPEED_25G)
        reached = (ingress_then == SPEED_25G and egress_then == SPEED_25G
                   and egress_last == SPEED_10G and copy.ingress_speed == SPEED_10G)
        window += reached
        kind = getattr(copy, "speed_kind", "fast" if copy.fast else "queued")
        kinds[kind] = kinds.get(kind, 0) + 1
        if reached:
            tally.check("window", not copy.fast, f"frame {copy.frame_id}: the model grants the "
                        f"fast path in the double-commit window (D {decision})")
    print(f"trials in the double-commit window: {window} of {scenario['notes']['trials']}, "
          "copy kinds: " + ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items())))
    tally.check("window", window > 0, "no trial put the second COMMIT in force from exactly "
                "D - 1 with the first in force by D - 2")
    speed_sweep.check_prefill(tally, expected, log, matcher, scenario)
