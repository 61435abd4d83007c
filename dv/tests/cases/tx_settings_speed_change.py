"""A COMMIT of new trailer and PTP settings swept across the departure of a copy whose egress
has just been committed to the other speed, while the PCS model keeps the old strobe pattern
until the frame gap that the interface allows.

Each trial sends a lead frame and then a PTP event message from a 25G ingress to one egress,
so that the message waits behind the lead frame. A first COMMIT flips the egress between 10G
and 25G, with the transmit model changing pattern at the first gap from seven cycles after
its write cycle. A second COMMIT, a few cycles later, changes the trailer mode and PTP
correction. The message must leave with the set of the cycle four before the strobe that
takes its /S/, so the second COMMIT, with write cycle w, applies exactly when that strobe is
in cycle w + 6 or later. A quiet round puts the egress back to its first speed.
"""

import struct

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station
from model import ethernet as eth
from model import packets
from model import registers as reg
from tx_commit_sweep import APPLIES_AFTER, carried, commit_writes, trial_message

# Ingress, egress and its first speed, and the offsets of the speed COMMIT's write from the
# message's due cycle. The egress drains the lead frame at its old speed, so its message
# leaves about the lead frame's length at that speed after its due cycle.
PATHS = (
    (0, 5, SPEED_10G, range(40, 100)),
    (1, 6, SPEED_25G, range(0, 40)),
)
LEAD_SIZES = (128, 256)
# Cycles from the speed COMMIT's write to the settings COMMIT's write
SECOND_AFTER = range(3, 14)
SETTINGS = ((1, 1), (2, 0), (0, 1), (1, 0), (2, 1), (0, 0))
TRIALS = 160
QUIET = 160
VLAN_BASE = 800
SEQUENCE_ID = 30
SETUP_COMMITS = 2


def config_value(speed, trailer, ptp):
    return speed | (1 << 1) | (trailer << 2) | (ptp << 4)


def build(seed):
    speeds = {egress: speed for _, egress, speed, _ in PATHS}
    stimulus, rng = new_case("tx_settings_speed_change", 8, seed, speeds)
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress, _, _, _ in PATHS}
    configure(stimulus, per_port=per_port)
    for ingress, egress, _, _ in PATHS:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)
    stimulus.commit()
    stimulus.notes["speed_rule"] = True
    stimulus.notes["max_cycles"] = 600_000
    stimulus.go()

    step = {egress: 0 for _, egress, _, _ in PATHS}
    sequence = []
    cycle = 40
    for tag in range(TRIALS):
        ingress, egress, first, offsets = PATHS[tag % len(PATHS)]
        lead_size = rng.choice(LEAD_SIZES)
        lead = packets.test_frame(station(egress), source(ingress), lead_size, 0x8000 + tag)
        message = trial_message(rng, ingress, tag, VLAN_BASE + ingress)
        due = cycle + frame_cycles(lead_size, SPEED_25G)
        stimulus.frame(ingress, cycle, lead, lane=rng.choice((0, 8)))
        stimulus.frame(ingress, due, message, lane=rng.choice((0, 8)))

        old = SETTINGS[(step[egress] - 1) % len(SETTINGS)] if step[egress] else (0, 0)
        new = SETTINGS[step[egress] % len(SETTINGS)]
        step[egress] += 1
        other = 1 - first
        speed_write = due + rng.choice(offsets)
        stimulus.write(reg.port_reg(egress, reg.PORT_CFG), config_value(other, *old),
                       cycle=speed_write)
        stimulus.change_speed_at_gap(egress, other, speed_write)
        stimulus.commit()
        stimulus.write(reg.port_reg(egress, reg.PORT_CFG), config_value(other, *new),
                       cycle=speed_write + rng.choice(SECOND_AFTER))
        stimulus.commit()
        sequence.append((egress, old, new, len(message) + 4))

        # Quiet round back to the first speed, with the new settings kept
        back = speed_write + max(offsets) + frame_cycles(1518, SPEED_10G)
        stimulus.write(reg.port_reg(egress, reg.PORT_CFG), config_value(first, *new), cycle=back)
        stimulus.change_speed_at_gap(egress, first, back)
        stimulus.commit()
        cycle = back + QUIET + rng.randrange(33)
    stimulus.notes["sequence"] = sequence
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each message left with the set the rule gives, and the sweep reached the boundary on
    both paths."""
    writes = commit_writes(tally, log)[SETUP_COMMITS:]
    # Three COMMITs a trial: speed, settings and the quiet round's
    settings_write = {tag: writes[3 * tag + 1] for tag in range(len(writes) // 3)}
    sequence = scenario["notes"]["sequence"]
    sent = {int(ident): bytes.fromhex(record["data"]) for ident, record in expected.frames.items()}
    seen = {}
    for frame in log.tx:
        if frame.broken:
            continue
        parsed = eth.Parsed(frame.data)
        if parsed.ptp_offset is None:
            continue
        parsed_tag = struct.unpack_from(">H", frame.data, parsed.ptp_offset + SEQUENCE_ID)[0]
        if parsed_tag not in settings_write or parsed_tag >= len(sequence):
            continue
        egress, old, new, length = sequence[parsed_tag]
        if frame.port != egress:
            continue
        write = settings_write[parsed_tag]
        wanted = tuple(new) if frame.cycle >= write + APPLIES_AFTER else tuple(old)
        found = carried(frame, sent[2 * parsed_tag + 1], length)
        tally.check("speed-commit-set", found == wanted,
                    f"message {parsed_tag} to port {egress}: /S/ strobe {frame.cycle - write} "
                    f"cycles after the settings COMMIT's write cycle, left with {found}, the "
                    f"rule gives {wanted}")
        seen.setdefault(egress, set()).add(frame.cycle - write)
    for _, egress, _, _ in PATHS:
        near = sorted(value for value in seen.get(egress, ()) if abs(value - APPLIES_AFTER) <= 4)
        print(f"port {egress}: /S/ strobe less the settings COMMIT's write cycle near the "
              f"boundary {near}")
        tally.check("speed-commit-reached", {APPLIES_AFTER - 1, APPLIES_AFTER} <= seen.get(
            egress, set()), f"port {egress}: no message had its /S/ strobe both 5 and 6 cycles "
            f"after its settings COMMIT's write cycle")
