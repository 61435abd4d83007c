"""MTU across its range, committed in the middle of a frame, with frames at and one byte over it."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

STEPS = (1518, 64, 65, 1519, 9215, 9216, 1518)
BRIDGE = 2000
# Ingress, egress: 25G to 25G, 10G to 10G and 10G to 25G (stored)
PATHS = ((0, 1), (4, 5), (6, 3))


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("mtu_range", 8, seed, speeds)
    configure(stimulus, mtu=STEPS[0])
    for _, egress in PATHS:
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)

    # Writes outside the range are clamped
    probe = reg.port_reg(7, reg.PORT_MTU)
    for value in (0, 63, 9217, 0x3FFF, 1518):
        stimulus.write(probe, value)
        stimulus.read(probe)
    stimulus.go()

    tag = 0
    cycle = 20
    for step, mtu in enumerate(STEPS):
        slot_end = cycle
        bridge_start = {}
        for ingress, egress in PATHS:
            speed = stimulus.pcs[ingress]["speed"]
            at = cycle
            for size in (mtu, mtu + 1, mtu):
                data = packets.test_frame(station(egress), source(ingress), size, tag)
                stimulus.frame(ingress, at, data, lane=rng.choice((0, 8)))
                tag += 1
                at += frame_cycles(size, speed) + 30
            bridge_start[ingress] = at
            slot_end = max(slot_end, at)
        if step + 1 == len(STEPS):
            cycle = slot_end
            break

        # A long frame on every ingress, with the next MTU committed while it arrives
        bridge = max(slot_end, max(bridge_start.values()))
        for ingress, egress in PATHS:
            data = packets.test_frame(station(egress), source(ingress), BRIDGE, tag)
            stimulus.frame(ingress, bridge, data, lane=0)
            tag += 1
        for ingress, _ in PATHS:
            stimulus.write(reg.port_reg(ingress, reg.PORT_MTU), STEPS[step + 1], cycle=bridge + 60)
        stimulus.commit()
        cycle = bridge + frame_cycles(BRIDGE, SPEED_10G) + 40
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_oversize",),
                           cycle=cycle + 3000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every MTU commit must land while a long frame arrives on each ingress."""
    commits = [done for _, done, address, data, _ in log.writes
               if address == reg.COMMIT and data & 1][1:]
    tally.check("commit-placement", len(commits) == len(STEPS) - 1, f"{len(commits)} commits")
    for commit in commits:
        for ingress, _ in PATHS:
            arriving = [ident for ident, (port, sof, _) in log.rx.items()
                        if port == ingress and sof < commit < log.rx_end.get(ident, 0)]
            tally.check("commit-placement", bool(arriving),
                        f"commit at {commit} found no frame arriving on port {ingress}")
