"""A COMMIT that changes the trailer mode and PTP correction together, swept across the
departure of fast-path and stored copies at 10G and 25G egresses, from both receive lanes.

A copy must leave with the committed transmit set of the cycle four before the strobe that
takes its /S/, so a COMMIT with write cycle w applies exactly to the copies whose /S/ strobe
is in cycle w + 6 or later. Besides the model's bytes, each copy is sorted here by the
trailer and correction it carries into the old set, the new set or a mix, and must carry the
set the rule gives.
"""

import struct

from common import SPEED_10G, configure, frame_cycles, new_case, source
from model import ethernet as eth
from model import packets
from model import registers as reg

# Ingress, egress, kind of copy, COMMIT offsets from the frame's due cycle that straddle the
# copy's departure, and trials per offset and receive lane. The stored copies leave less
# regularly, so their range is wider.
PATHS = (
    (0, 1, "fast 25G", range(8, 22), 4),
    (4, 5, "fast 10G", range(6, 20), 4),
    (6, 2, "stored 10G to 25G", range(30, 68), 4),
    (3, 7, "stored 25G to 10G", range(18, 46), 3),
)
STORE_INGRESS = 3
LANES = (0, 8)
# Each step changes both the trailer mode and PTP correction from the one before
SETTINGS = ((1, 1), (2, 0), (0, 1), (1, 0), (2, 1), (0, 0))
TRIAL = 250
SETUP_COMMITS = 2
VLAN_BASE = 600
SEQUENCE_ID = 30
CORRECTION = 8
# Cycles from a COMMIT's write cycle to the first /S/ strobe that takes it, and to its response
APPLIES_AFTER = 6
RESPONSE_AFTER = 2
TRAILER_GROWTH = {0: 0, 1: 16, 2: 12}


def config_value(speed, trailer, ptp):
    return speed | (1 << 1) | (trailer << 2) | (ptp << 4)


def trial_message(rng, ingress, tag, vlan):
    """A PTP event message of one trial, over UDP or Ethernet, tagged with vlan about one time
    in three."""
    vid = vlan if rng.random() < 0.3 else None
    if rng.random() < 0.5:
        return packets.ptp_event_udp(source(ingress), tag, 0, rng.getrandbits(40), vid=vid,
                                     length=rng.choice((90, 128)))
    return packets.ptp_event_ethernet(source(ingress), tag, 0, rng.getrandbits(40), vid=vid,
                                      length=rng.choice((64, 128)))


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("tx_commit_sweep", 8, seed, speeds)
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress, _, _, _, _ in PATHS}
    per_port[STORE_INGRESS]["cut"] = 0
    configure(stimulus, per_port=per_port)
    for ingress, egress, _, _, _ in PATHS:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)
    stimulus.commit()
    stimulus.go()
    stimulus.notes["max_cycles"] = 400_000

    # Every offset from each receive lane, in random order and at random strobe phases
    trials = [(path, offset, lane) for path in PATHS for offset in path[3] for lane in LANES
              for _ in range(path[4])]
    rng.shuffle(trials)
    step = {egress: 0 for _, egress, _, _, _ in PATHS}
    sequence = []
    cycle = 40
    for tag, ((ingress, egress, _, _, _), offset, lane) in enumerate(trials):
        data = trial_message(rng, ingress, tag, VLAN_BASE + ingress)
        stimulus.frame(ingress, cycle, data, lane=lane)
        old = SETTINGS[(step[egress] - 1) % len(SETTINGS)] if step[egress] else (0, 0)
        new = SETTINGS[step[egress] % len(SETTINGS)]
        step[egress] += 1
        sequence.append((egress, old, new, len(data) + 4, lane))
        speed = stimulus.pcs[egress]["speed"]
        stimulus.write(reg.port_reg(egress, reg.PORT_CFG), config_value(speed, *new),
                       cycle=cycle + offset - 8)
        stimulus.commit()
        cycle += max(TRIAL, frame_cycles(len(data) + 4, SPEED_10G) + offset + 100)
        cycle += rng.randrange(33)
    stimulus.notes["sequence"] = sequence
    return stimulus


def carried(frame, sent, length):
    """Trailer mode and PTP correction that a copy left with, or None when they do not fit."""
    growth = len(frame.data) - length
    modes = [mode for mode, extra in TRAILER_GROWTH.items() if extra == growth]
    parsed = eth.Parsed(frame.data)
    if len(modes) != 1 or parsed.ptp_offset is None:
        return None
    field = parsed.ptp_offset + CORRECTION
    before = struct.unpack_from(">Q", sent, field)[0]
    after = struct.unpack_from(">Q", frame.data, field)[0]
    return modes[0], int(before != after)


def commit_writes(tally, log):
    """Write cycle of every COMMIT, each checked to be answered two cycles later, as the model
    counts a COMMIT from its first response cycle."""
    written = []
    for index, (_, done, address, data, _) in enumerate(log.writes):
        if address != reg.COMMIT or not data & 1:
            continue
        taken = log.write_taken[index] if index < len(log.write_taken) else None
        tally.check("commit-response", taken is not None and done == taken + RESPONSE_AFTER,
                    f"COMMIT written in cycle {taken} answered first in cycle {done}")
        written.append(taken)
    return written


def check(tally, expected, log, matcher, scenario):
    """Each COMMIT answered on time, each copy left with the old or new set as the rule gives,
    and the sweep reached both sides of the boundary on every path from both lanes."""
    trial_write = dict(enumerate(commit_writes(tally, log)[SETUP_COMMITS:]))
    sequence = scenario["notes"]["sequence"]
    sent = {int(ident): bytes.fromhex(record["data"]) for ident, record in expected.frames.items()}
    names = {egress: name for _, egress, name, _, _ in PATHS}
    seen = {}
    sides = {}
    for frame in log.tx:
        parsed = eth.Parsed(frame.data)
        if frame.broken or parsed.ptp_offset is None:
            continue
        tag = struct.unpack_from(">H", frame.data, parsed.ptp_offset + SEQUENCE_ID)[0]
        write = trial_write.get(tag)
        if tag >= len(sequence) or write is None:
            continue
        egress, old, new, length, lane = sequence[tag]
        wanted = tuple(new) if frame.cycle >= write + APPLIES_AFTER else tuple(old)
        found = carried(frame, sent[tag], length)
        side = "new" if found == tuple(new) else "old" if found == tuple(old) else "mixed"
        sides.setdefault(names[egress], {}).setdefault(side, 0)
        sides[names[egress]][side] += 1
        tally.check("commit-set", found == wanted, f"frame {tag} to port {egress}: /S/ strobe "
                    f"{frame.cycle - write} cycles after the COMMIT's write cycle, left with "
                    f"trailer and correction {found}, the rule gives {wanted} (old {tuple(old)}, "
                    f"new {tuple(new)})")
        seen.setdefault((egress, lane), set()).add(frame.cycle - write)
        seen.setdefault((egress, "tx", frame.lane), set()).add(frame.cycle - write)
    for _, egress, name, _, _ in PATHS:
        for lane in LANES:
            near = seen.get((egress, lane), set())
            tally.check("commit-reached", {APPLIES_AFTER - 1, APPLIES_AFTER} <= near,
                        f"{name}, receive lane {lane}: no copy had its /S/ strobe both 5 and 6 "
                        f"cycles after its COMMIT's write cycle")
        lanes = {lane: sorted(offset for offset in seen.get((egress, "tx", lane), set())
                              if abs(offset - APPLIES_AFTER) <= 4) for lane in LANES}
        print(f"{name}: sets carried {sides.get(name, {})}, /S/ strobe less write cycle near the "
              f"boundary by egress lane {lanes}")
