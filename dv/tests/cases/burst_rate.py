"""Back-to-back bursts at 25G from one ingress to one egress, beyond 64-byte frames.

Each ingress sends its burst at full line rate, so the copies queue behind one
another at the egress and must be read from the buffer at least as fast as
the line. One burst is of 96-byte frames, one of 256-byte frames and one of a
multicast group whose copies go to two egresses at once. Every frame must
leave, and once the egress has a standing backlog its gaps must average the
12 bytes of the deficit idle count.
"""

from common import configure, new_case, source, station
from model import packets

GROUP = 0xE1030303
# Ingress, egresses, frame length, frame count
PATHS = ((0, (1,), 96, 2000), (2, (3,), 256, 800), (4, (5, 6), 64, 2000))
START = 40
SETTLE = 50
MEAN_GAP = 12
DEFICIT_MAX = 7


def build(seed):
    stimulus, _ = new_case("burst_rate", 8, seed)
    configure(stimulus)
    for ingress, egresses, _, _ in PATHS:
        if len(egresses) == 1:
            stimulus.uc_insert(1, packets.mac_bytes(station(egresses[0])), egresses[0])
        else:
            stimulus.mc_insert(1, GROUP, sum(1 << port for port in egresses))
    stimulus.go()

    bursts = []
    tag = 0
    for ingress, egresses, length, count in PATHS:
        frames = []
        for _ in range(count):
            if len(egresses) == 1:
                data = packets.test_frame(station(egresses[0]), source(ingress), length, tag)
            else:
                data = packets.multicast_frame(GROUP, source(ingress), length, tag)
            # Every frame is due at the start, so the receive model sends them back to back
            frames.append(stimulus.frame(ingress, START, data))
            tag += 1
        for egress in egresses:
            bursts.append({"egress": egress, "length": length, "frames": frames})
    stimulus.notes["bursts"] = bursts
    stimulus.notes["max_cycles"] = 120_000
    stimulus.drain = 4000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """All frames of each burst leave, and their gaps average 12 bytes."""
    for burst in scenario["notes"]["bursts"]:
        egress = int(burst["egress"])
        name = f"{burst['length']}-byte burst to port {egress}"
        idents = set(burst["frames"])
        sent = [frame for copy, frame in matcher.matched
                if copy.egress == egress and copy.frame_id in idents and not frame.error]
        tally.check("burst-delivery", len(sent) == len(idents),
                    f"{name}: {len(sent)} of {len(idents)} frames left whole")
        sent.sort(key=lambda frame: frame.cycle)
        gaps = [frame.gap for frame in sent[SETTLE + 1:]]
        if not gaps:
            tally.check("burst-rate", False, f"{name}: no gap to measure")
            continue
        total = sum(gaps)
        count = len(gaps)
        print(f"{name}: {len(sent)} frames, after the first {SETTLE} mean gap "
              f"{total / count:.2f} bytes, {min(gaps)} to {max(gaps)}")
        tally.check("burst-rate", total <= MEAN_GAP * count + DEFICIT_MAX,
                    f"{name}: {count} gaps add up to {total} bytes, more than "
                    f"{MEAN_GAP * count + DEFICIT_MAX}, mean {total / count:.2f}")
        tally.check("burst-rate", total >= MEAN_GAP * count - DEFICIT_MAX,
                    f"{name}: {count} gaps add up to {total} bytes, fewer than "
                    f"{MEAN_GAP * count - DEFICIT_MAX}")
