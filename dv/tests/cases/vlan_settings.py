"""VLAN membership, untagging and the port VID changed mid-traffic."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

VID = 10
INGRESS = 0
# Member and untag maps of VLAN 10, and the port VID of the ingress, per step
STEPS = (
    ((1 << 0) | (1 << 1) | (1 << 2) | (1 << 3), 0, 1),
    ((1 << 0) | (1 << 1) | (1 << 2) | (1 << 3) | (1 << 5) | (1 << 6), (1 << 2) | (1 << 5), VID),
    ((1 << 1) | (1 << 2) | (1 << 3), 1 << 1, VID),
    ((1 << 0) | (1 << 4) | (1 << 7), (1 << 4) | (1 << 7), 1),
    ((1 << 0) | (1 << 3) | (1 << 6), (1 << 3) | (1 << 6), VID),
)
# Frame starts keep clear of each table command, where the order is free
CLEAR = (40, 60)
BRIDGE = 1518


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("vlan_settings", 8, seed, speeds)
    configure(stimulus)
    stimulus.uc_insert(VID, packets.mac_bytes(station(3)), 3)
    stimulus.uc_insert(1, packets.mac_bytes(station(3)), 3)
    members, untag, _ = STEPS[0]
    stimulus.vlan_write(VID, members, untag)
    stimulus.go()

    tag = 0
    cycle = 20
    speed = stimulus.pcs[INGRESS]["speed"]
    for index, (members, untag, port_vid) in enumerate(STEPS):
        if index:
            # Table command first, then the port VID committed during a long frame
            stimulus.write(reg.TBL_VID, VID, cycle=cycle)
            stimulus.write(reg.TBL_MAP_LO, members)
            stimulus.write(reg.TBL_MAP_HI, 0)
            stimulus.write(reg.TBL_UNTAG_LO, untag)
            stimulus.write(reg.TBL_UNTAG_HI, 0)
            stimulus.table_command(reg.TBL_OP_VLAN_WRITE, reg.TBL_VLAN)
            cycle += 200
            data = packets.test_frame(packets.mac(0x900 + tag), source(INGRESS), BRIDGE, tag,
                                      vid=VID)
            stimulus.frame(INGRESS, cycle, data, lane=0)
            tag += 1
            stimulus.write(reg.port_reg(INGRESS, reg.PORT_VID), port_vid, cycle=cycle + 60)
            stimulus.commit()
            cycle += frame_cycles(BRIDGE, speed) + 20

        at = cycle
        for _ in range(8):
            size = rng.choice((64, 68, 200, 900))
            kind = rng.choice(("flood", "unicast", "untagged", "vid1"))
            if kind == "flood":
                data = packets.test_frame(packets.mac(0x900 + tag), source(INGRESS), size, tag,
                                          vid=VID)
            elif kind == "unicast":
                data = packets.test_frame(station(3), source(INGRESS), size, tag, vid=VID)
            elif kind == "untagged":
                data = packets.test_frame(station(3), source(INGRESS), size, tag)
            else:
                data = packets.test_frame(station(3), source(INGRESS), size, tag, vid=1)
            stimulus.frame(INGRESS, at, data, lane=rng.choice((0, 8)))
            tag += 1
            at += frame_cycles(size, speed) + rng.randrange(10, 60)
        cycle = at + 3 * frame_cycles(900, SPEED_10G)
    stimulus.read_counters([INGRESS], ("drop_vlan",), cycle=cycle + 2000)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 2200)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Frames stay clear of the VLAN writes, and the ingress counts its non-member drops."""
    commands = [issue for issue, _, address, *_ in log.writes if address == reg.TBL_CMD]
    polls = [done for _, done, address, *_ in log.polls if address == reg.TBL_STATUS]
    for issue in commands[-(len(STEPS) - 1):]:
        finish = min((done for done in polls if done > issue), default=issue)
        inside = [ident for ident, (_, sof, _) in log.rx.items()
                  if issue - CLEAR[0] <= sof <= finish + CLEAR[1]]
        tally.check("vlan", not inside, f"frames {inside} start within the VLAN write at {issue}")
    dropped = sum(1 for result in expected.results.values()
                  if result.get("decision", {}).get("drop") == "vlan")
    reads = [read for read in log.reads if read[2] == reg.counter_reg(INGRESS, "drop_vlan")]
    tally.check("vlan", bool(reads) and reads[0][3] == dropped,
                f"CNT_DROP_VLAN reads {reads[0][3] if reads else None}, expected {dropped}")
    tally.check("vlan", dropped > 0, "no frame met a VLAN without its ingress")
