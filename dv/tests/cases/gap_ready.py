"""Egresses with a standing backlog of stored copies, so the next frame is always ready."""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets

# Egress and the ingresses that overload it; every copy is stored whole first
GROUPS = ((1, (4, 5, 6, 7)), (3, (0, 2)))
STORED_INGRESSES = (0, 2)
PTP_EGRESS = 3
# Share of frames to the PTP egress that are Syncs over Ethernet and over UDP, and then
# Follow_Ups over Ethernet, which are not event messages and so may start in lane 0
PTP_SHARE = 0.3
GENERAL_SHARE = 0.1
FOLLOW_UP = 8
SIZES = (64, 64, 100, 200, 300, 1000, 1518)
LOAD = {SPEED_10G: 0.9, 1: 0.7}
LENGTH = 20000


def build(seed, ptp=False):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("gap_ready_ptp" if ptp else "gap_ready", 8, seed, speeds)
    per_port = {port: {"cut": 0} for port in STORED_INGRESSES}
    per_port[PTP_EGRESS] = {"ptp": 1}
    configure(stimulus, per_port=per_port)
    for egress, _ in GROUPS:
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    tag = 0
    for egress, ingresses in GROUPS:
        for ingress in ingresses:
            speed = stimulus.pcs[ingress]["speed"]
            cycle = 20 + rng.randrange(30)
            while cycle < LENGTH:
                size = rng.choice(SIZES)
                kind = rng.random()
                if ptp and egress == PTP_EGRESS and kind < PTP_SHARE / 2:
                    # Syncs over Ethernet and UDP, sent to the station so they do not flood
                    data = packets.ptp_sync_ethernet(source(ingress), tag, rng.getrandbits(32),
                                                     length=max(size, 64))
                    data = packets.mac_bytes(station(egress)) + data[6:]
                elif ptp and egress == PTP_EGRESS and kind < PTP_SHARE:
                    data = packets.ptp_sync_udp(source(ingress), tag, rng.getrandbits(32),
                                                length=max(size, 90))
                    data = packets.mac_bytes(station(egress)) + data[6:]
                elif ptp and egress == PTP_EGRESS and kind < PTP_SHARE + GENERAL_SHARE:
                    sync = packets.ptp_sync_ethernet(source(ingress), tag, rng.getrandbits(32),
                                                     length=max(size, 64))
                    data = (packets.mac_bytes(station(egress)) + sync[6:14]
                            + bytes([(sync[14] & 0xF0) | FOLLOW_UP]) + sync[15:])
                else:
                    data = packets.test_frame(station(egress), source(ingress), size, tag)
                stimulus.frame(ingress, cycle, data, lane=rng.choice((-1, 0, 8)))
                tag += 1
                cycle += int(frame_cycles(len(data), speed) / LOAD[speed])
    stimulus.drain = 8000
    stimulus.notes["max_cycles"] = 200_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The situation was reached: some gaps were held to the shortest allowed."""
    print(f"gaps checked as ready: {tally.groups.get('gap-ready', (0, 0))}")
    passed, failed = tally.groups.get("gap-ready", (0, 0))
    tally.check("gap-ready-reached", passed + failed >= 100,
                f"only {passed + failed} gaps found before a copy known to be ready")
