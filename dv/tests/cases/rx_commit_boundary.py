"""A COMMIT of the receive settings swept across a frame's /S/ and first data word."""

from common import SPEED_10G, configure, new_case, station
from model import packets
from model import registers as reg

# Speed is not swept. Its PCS pattern changes at a frame gap, and a frame whose speed setting
# and pattern disagree has no outcome that the interface gives.

# Per ingress: the VLAN of each set, and the egresses that the flood of each VLAN reaches
INGRESSES = {
    0: ((40, (2, 3)), (41, (4, 5))),
    1: ((42, (6,)), (43, (7,))),
}
PORTS_10G = (1, 6, 7)
TRAILER_PORTS = (2, 4, 6, 7)
# Receive compensation of each set, 18.5 ns in the second
RX_COMP = (0, 0x0012_8000)
OFFSETS = range(-6, 13)
POINT_CYCLES = 1500
SIZES = (64, 300)


def settings_value(speed, which):
    """PORT_CFG of an ingress: the first set cuts through and does not learn."""
    cut = 1 if which == 0 else 0
    learn = 0 if which == 0 else 1
    return speed | (cut << 1) | (learn << 5)


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in PORTS_10G}
    stimulus, rng = new_case("rx_commit_boundary", ports, seed, speeds)
    per_port = {port: {"trailer": 1 if port in TRAILER_PORTS else 0} for port in range(ports)}
    for ingress, sets in INGRESSES.items():
        per_port[ingress].update(vid=sets[0][0], rx_comp=RX_COMP[0],
                                 learn=(settings_value(0, 0) >> 5) & 1,
                                 cut=(settings_value(0, 0) >> 1) & 1)
    configure(stimulus, per_port=per_port)
    for ingress, sets in INGRESSES.items():
        for vid, egresses in sets:
            members = (1 << ingress) | sum(1 << port for port in egresses)
            stimulus.vlan_write(vid, members, members)
    stimulus.go()

    tag = 0
    which = 0
    cycle = 400
    points = []
    for offset in OFFSETS:
        for turn in range(2):
            which ^= 1
            for ingress, sets in INGRESSES.items():
                speed = stimulus.pcs[ingress]["speed"]
                stimulus.write(reg.port_reg(ingress, reg.PORT_CFG), settings_value(speed, which),
                               cycle=cycle - 300 if ingress == 0 else 0)
                stimulus.write(reg.port_reg(ingress, reg.PORT_VID), sets[which][0])
                stimulus.write(reg.port_reg(ingress, reg.PORT_RX_COMP), RX_COMP[which])
            stimulus.write(reg.COMMIT, 1, cycle=cycle)
            frames = []
            for ingress in INGRESSES:
                # A new source each time, so a learn shows as an event; the DA floods
                sa = packets.mac(0x30_0000 + tag, prefix=0x02)
                data = packets.test_frame(station(0x3F), sa, rng.choice(SIZES), tag)
                frames.append(stimulus.frame(ingress, cycle + offset, data,
                                             lane=rng.choice((0, 8))))
                tag += 1
            points.append({"new": which, "frames": frames})
            cycle += POINT_CYCLES
    stimulus.notes["points"] = points
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each frame shows one whole set, the new one exactly from three cycles after the write."""
    # The first COMMIT is the set-up's
    commits = [index for index, (_, _, address, _, _) in enumerate(log.writes)
               if address == reg.COMMIT][1:]
    # Egresses that sent each source address, matched or not
    seen_ports = {}
    for frame in log.tx:
        seen_ports.setdefault(frame.data[6:12], set()).add(frame.port)
    learned = set()
    for beats in log.cpu_frames():
        if len(beats) == 1 and beats[0][1] >> 127:
            learned.add((beats[0][1] >> 15) & ((1 << 48) - 1))
    frames = {frame["id"]: frame for frame in scenario["frames"]}
    splits = {}
    for number, point in enumerate(scenario["notes"]["points"]):
        if number >= len(commits) or log.write_taken[commits[number]] is None:
            tally.check("rx-commit", False, f"COMMIT {number} has no write cycle in the log")
            continue
        written = log.write_taken[commits[number]]
        for ident in point["frames"]:
            ingress = frames[ident]["port"]
            _, sof, _ = log.rx[ident]
            new = sof >= written + 3
            wanted = point["new"] if new else point["new"] ^ 1
            sets = INGRESSES[ingress]
            sa = bytes.fromhex(frames[ident]["data"])[6:12]
            ports = seen_ports.get(sa, set())
            vlan_side = [side for side in (0, 1) if ports and ports <= set(sets[side][1])]
            sa = int.from_bytes(sa, "big")
            learn_side = 1 if sa in learned else 0
            splits.setdefault(sof - written, set()).add((vlan_side[0] if vlan_side else None,
                                                          learn_side, wanted))
            tally.check("rx-commit", vlan_side == [wanted] and learn_side == wanted,
                        f"frame {ident} on port {ingress}, /S/ {sof - written} cycles after the "
                        f"COMMIT write: owed set {wanted}, VLAN of set {vlan_side} (egresses "
                        f"{sorted(ports)}), learning of set {learn_side}")
    for distance in sorted(splits):
        mixed = any(vlan != learn or vlan != wanted for vlan, learn, wanted in splits[distance])
        print(f"/S/ at write + {distance}: {'mixed or wrong' if mixed else 'one whole set'}")
