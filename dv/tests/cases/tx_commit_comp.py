"""A COMMIT of a new transmit compensation swept across the departure of PTP event messages
at 10G and 25G egresses with correction on, on the fast path and from the buffer.

Each copy's correctionField must add the compensation committed four cycles before the
strobe that takes its /S/. The model's bytes check the field and the UDP checksum, so a copy
whose residence took the compensation of another cycle fails there.
"""

import struct

from common import SPEED_10G, configure, frame_cycles, new_case
from model import ethernet as eth
from model import registers as reg
from tx_commit_sweep import APPLIES_AFTER, commit_writes, trial_message

# Ingress, egress, kind of copy, COMMIT offsets from the frame's due cycle that straddle the
# copy's departure, and trials per offset and receive lane
PATHS = (
    (0, 1, "fast 25G", range(8, 22), 3),
    (4, 5, "fast 10G", range(6, 20), 3),
    (6, 2, "stored 10G to 25G", range(30, 68), 2),
    (3, 7, "stored 25G to 10G", range(18, 46), 2),
)
STORE_INGRESS = 3
LANES = (0, 8)
TRIAL = 250
SETUP_COMMITS = 2
VLAN_BASE = 700
SEQUENCE_ID = 30


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("tx_commit_comp", 8, seed, speeds)
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress, _, _, _, _ in PATHS}
    per_port[STORE_INGRESS]["cut"] = 0
    configure(stimulus, per_port=per_port, ptp=1)
    for ingress, egress, _, _, _ in PATHS:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)
    stimulus.commit()
    stimulus.go()
    stimulus.notes["max_cycles"] = 400_000

    trials = [(path, offset, lane) for path in PATHS for offset in path[3] for lane in LANES
              for _ in range(path[4])]
    rng.shuffle(trials)
    cycle = 40
    for tag, ((ingress, egress, _, _, _), offset, lane) in enumerate(trials):
        data = trial_message(rng, ingress, tag, VLAN_BASE + ingress)
        stimulus.frame(ingress, cycle, data, lane=lane)
        stimulus.write(reg.port_reg(egress, reg.PORT_TX_COMP), rng.randrange(1, 1 << 16),
                       cycle=cycle + offset - 8)
        stimulus.commit()
        cycle += max(TRIAL, frame_cycles(len(data) + 4, SPEED_10G) + offset + 100)
        cycle += rng.randrange(33)
    stimulus.notes["trials"] = len(trials)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each COMMIT answered on time, and on every path some copy's /S/ strobe came 5 and some
    6 cycles after its COMMIT's write cycle, the last that does not apply and the first that
    does."""
    trial_write = dict(enumerate(commit_writes(tally, log)[SETUP_COMMITS:]))
    seen = {}
    for frame in log.tx:
        parsed = eth.Parsed(frame.data)
        if frame.broken or parsed.ptp_offset is None:
            continue
        tag = struct.unpack_from(">H", frame.data, parsed.ptp_offset + SEQUENCE_ID)[0]
        write = trial_write.get(tag)
        if tag >= scenario["notes"]["trials"] or write is None:
            continue
        seen.setdefault(frame.port, set()).add(frame.cycle - write)
    for _, egress, name, _, _ in PATHS:
        near = seen.get(egress, set())
        tally.check("commit-reached", {APPLIES_AFTER - 1, APPLIES_AFTER} <= near,
                    f"{name}: no copy had its /S/ strobe both 5 and 6 cycles after its "
                    f"COMMIT's write cycle")
        print(f"{name}: /S/ strobe less write cycle near the boundary "
              f"{sorted(offset for offset in near if abs(offset - APPLIES_AFTER) <= 4)}")
