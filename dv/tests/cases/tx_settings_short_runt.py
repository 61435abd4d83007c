"""A COMMIT of a new trailer mode swept across the departure of runts of 24 to 36 bytes, on
the fast path at 10G and 25G and read from the buffer at a 10G egress.

A runt leaves stomped, and one this short is whole in the editor before its /S/ leaves. It
still takes the set of the cycle four before its /S/ strobe like any other copy. The case
sorts each copy by the trailer it carries into the old or the new mode: with the COMMIT's set
in force from two cycles after its write cycle w, a copy whose /S/ strobe is in cycle t takes
the new mode exactly when w + 2 is at or before t - 4. Copies read from the buffer may be
dropped, as the interface allows for a cut-through copy whose frame ends bad before its /S/
leaves, and in practice they all are, so only the fast paths reach the rule's edge.
"""

import struct

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg
from tx_commit_sweep import commit_writes

# Ingress, egress, kind of copy, offsets of the PORT_CFG write from the frame's due cycle (the
# COMMIT follows it by two or three cycles) and trials per offset and receive lane
PATHS = (
    (0, 1, "fast 25G", range(-8, 16), 3),
    (4, 5, "fast 10G", range(-4, 20), 3),
    (3, 7, "buffered 25G to 10G", range(-4, 36, 2), 2),
)
LANES = (0, 8)
SIZES = (24, 30, 36)
MODES = (1, 2, 0)
TRIAL = 220
SETUP_COMMITS = 2
VLAN_BASE = 500
TAG_OFFSET = 14
TRAILER_GROWTH = {0: 0, 1: 16, 2: 12}
COMMITTED_AFTER = 2
LEAD = 4


def config_value(speed, trailer):
    return speed | (1 << 1) | (trailer << 2)


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("tx_settings_short_runt", 8, seed, speeds)
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress, _, _, _, _ in PATHS}
    configure(stimulus, per_port=per_port)
    for ingress, egress, _, _, _ in PATHS:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)
    stimulus.commit()
    stimulus.go()
    stimulus.notes["max_cycles"] = 400_000

    trials = [(path, offset, lane) for path in PATHS for offset in path[3] for lane in LANES
              for _ in range(path[4])]
    rng.shuffle(trials)
    step = {egress: 0 for _, egress, _, _, _ in PATHS}
    sequence = []
    cycle = 40
    for tag, ((ingress, egress, _, _, _), offset, lane) in enumerate(trials):
        size = rng.choice(SIZES)
        data = packets.test_frame(station(egress), source(ingress), size, tag)
        ident = stimulus.frame(ingress, cycle, data, lane=lane)
        old = MODES[(step[egress] - 1) % len(MODES)] if step[egress] else 0
        new = MODES[step[egress] % len(MODES)]
        step[egress] += 1
        sequence.append((ident, egress, old, new, len(data) + 4))
        speed = stimulus.pcs[egress]["speed"]
        stimulus.write(reg.port_reg(egress, reg.PORT_CFG), config_value(speed, new),
                       cycle=cycle + offset)
        stimulus.commit()
        cycle += max(TRIAL, frame_cycles(size, SPEED_10G) + offset + 100) + rng.randrange(33)
    stimulus.notes["sequence"] = sequence
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each runt left with the old or the new mode as the rule gives, and the sweep reached
    the rule's edge on the fast paths."""
    trial_write = dict(enumerate(commit_writes(tally, log)[SETUP_COMMITS:]))
    sequence = scenario["notes"]["sequence"]
    upper = {}
    for frame in log.tx:
        if frame.broken or len(frame.data) < TAG_OFFSET + 4:
            continue
        tag = struct.unpack_from(">I", frame.data, TAG_OFFSET)[0]
        write = trial_write.get(tag)
        if tag >= len(sequence) or write is None:
            continue
        ident, egress, old, new, length = sequence[tag]
        if frame.port != egress:
            continue
        received = log.rx_end.get(ident)
        tally.check("runt-received", received is not None, f"frame {tag}: no receive end")
        if received is None:
            continue
        committed = write + COMMITTED_AFTER
        growth = len(frame.data) - length
        found = [mode for mode, extra in TRAILER_GROWTH.items() if extra == growth]
        allowed = {new} if committed <= frame.cycle - LEAD else {old}
        tally.check("runt-stomped", frame.error, f"frame {tag} to port {egress} left unstomped")
        tally.check("runt-set", len(found) == 1 and found[0] in allowed,
                    f"frame {tag} to port {egress}: /S/ strobe {frame.cycle - write} and receive "
                    f"/T/ {received - write} cycles after the COMMIT's write cycle, grew by "
                    f"{growth} bytes, the rule allows modes {sorted(allowed)} (old {old}, "
                    f"new {new})")
        upper.setdefault(egress, set()).add(frame.cycle - LEAD - committed)
    for _, egress, name, _, _ in PATHS:
        near_upper = sorted(value for value in upper.get(egress, ()) if abs(value) <= 3)
        print(f"{name}: t - 4 less the COMMIT's first cycle near 0 {near_upper}")
        if name.startswith("fast"):
            tally.check("runt-reached", {-1, 0} <= upper.get(egress, set()),
                        f"{name}: no copy had its COMMIT's set first in force at t - 4 and t - 3")
