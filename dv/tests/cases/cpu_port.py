"""CPU traps of every reason, injects to one, several and all ports, and a long CPU stall."""

from scapy.contrib.igmp import IGMP
from scapy.contrib.igmpv3 import IGMPv3, IGMPv3gr, IGMPv3mr
from scapy.layers.inet import IP

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

GROUP = 0xEF010203
GROUP_CPU = 0xEF010204
SPACING = 400
STALL = 14000

FLOOD_UC = 1 << 0
CPU_UC = 1 << 1
FLOOD_MC = 1 << 2
CPU_MC = 1 << 3
CPU_BCAST = 1 << 4
TRAP_IGMP = 1 << 5
PTP_COPY = 1 << 6
PTP_REDIRECT = 2 << 6


def igmp_frames(sa, vid):
    """IGMPv2 report and leave, an IGMPv3 report and a general query."""
    report_v3 = IP(src="10.0.0.5", dst="224.0.0.22", ttl=1) / IGMPv3(type=0x22) / \
        IGMPv3mr(records=[IGMPv3gr(rtype=4, maddr=packets.ip_text(GROUP))])
    query = IP(src="10.0.0.1", dst="224.0.0.1", ttl=1) / IGMP(type=0x11, gaddr="0.0.0.0")
    leave = IP(src="10.0.0.5", dst="224.0.0.2", ttl=1) / \
        IGMP(type=0x17, gaddr=packets.ip_text(GROUP))
    frames = [packets.igmp_report(sa, GROUP, 0x33, vid=vid)]
    for packet, group in ((report_v3, 0xE0000016), (query, 0xE0000001), (leave, 0xE0000002)):
        head = packets.ethernet(packets.group_mac(group), sa, vid) / packet
        frames.append(packets.fill(head, 64 if len(bytes(head)) < 60 else len(bytes(head)) + 4,
                                   0x44))
    return frames


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("cpu_port", 8, seed, speeds)
    # Port 0 takes jumbo frames, so its admission reserves 37 of its 64 pages
    per_port = {0: {"mtu": 9216}, 1: {"trailer": 1}, 5: {"trailer": 2}, 6: {"trailer": 1}}
    configure(stimulus, ptp=1, per_port=per_port)
    base = FLOOD_UC | FLOOD_MC | TRAP_IGMP
    stimulus.write(reg.FORWARD_CTRL, base | PTP_COPY)
    # Port 0 reserves 37 pages for its MTU and the stalled CPU's copies take 3 pages
    # each, so the limit is set low enough that a full CPU queue never blocks admission
    stimulus.write(reg.CPU_PAGE_LIMIT, 64 - 37 - 3 + 1)
    stimulus.write(reg.DEVICE_ID, 0x77)
    for port in range(8):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.uc_insert(1, packets.mac_bytes(station(8)), 8)
    stimulus.mc_insert(1, GROUP, 0b0110_0110)
    stimulus.mc_insert(1, GROUP_CPU, 0b1_0010_0010)
    # PTP over UDP goes to ports 1 and 5, away from the unicast traffic below
    stimulus.mc_insert(1, 0xE0000181, 0b0010_0010)
    stimulus.go()
    tag = 0
    cycle = 100

    def send(port, data, lane=None, **options):
        nonlocal tag, cycle
        stimulus.frame(port, cycle, data, lane=rng.choice((0, 8)) if lane is None else lane,
                       **options)
        tag += 1
        cycle += max(SPACING, 2 * frame_cycles(len(data), SPEED_10G) + 80)

    # IGMP traps and PTP copies from a 25G and a 10G port, untagged and tagged
    for ingress in (0, 4):
        for vid in (None, 1):
            for data in igmp_frames(source(ingress), vid):
                send(ingress, data)
            send(ingress, packets.ptp_event_udp(source(ingress), tag, tag % 4, 0x100, vid=vid))
            send(ingress, packets.ptp_event_ethernet(source(ingress), tag, tag % 4, vid=vid))

    # Misses to the CPU alone, broadcast to everyone and the CPU, table entries holding
    # the CPU
    stimulus.write(reg.FORWARD_CTRL, CPU_UC | CPU_MC | CPU_BCAST | TRAP_IGMP, cycle=cycle)
    cycle += SPACING
    for ingress in (2, 6):
        send(ingress, packets.test_frame(packets.mac(0x9999), source(ingress), 100, tag))
        send(ingress, packets.test_frame("01:80:c2:00:00:44", source(ingress), 100, tag))
        send(ingress, packets.test_frame("ff:ff:ff:ff:ff:ff", source(ingress), 300, tag))
        send(ingress, packets.test_frame(station(8), source(ingress), 200, tag, vid=1))
        send(ingress, packets.multicast_frame(GROUP_CPU, source(ingress), 128, tag))
        send(ingress, packets.multicast_frame(GROUP, source(ingress), 128, tag))

    # PTP event messages redirected to the CPU alone
    stimulus.write(reg.FORWARD_CTRL, base | PTP_REDIRECT, cycle=cycle)
    cycle += SPACING
    for ingress in (3, 7):
        send(ingress, packets.ptp_event_udp(source(ingress), tag, 1, 0, vid=1))
        send(ingress, packets.ptp_event_ethernet(source(ingress), tag, 3))

    # Injected frames to one port, to several and to every port, and a PTP message that
    # the egresses with correction on must correct from the inject stamp
    stimulus.write(reg.FORWARD_CTRL, base | PTP_COPY, cycle=cycle)
    everyone = (1 << 8) - 1
    injects = (
        (1 << 1, packets.test_frame(station(1), packets.mac(0x77), 64, tag)[:60]),
        (1 << 5, packets.test_frame(station(5), packets.mac(0x77), 65, tag)[:61]),
        (0b0110_0110, packets.multicast_frame(GROUP, packets.mac(0x77), 1518, tag)[:1514]),
        (everyone, packets.test_frame("ff:ff:ff:ff:ff:ff", packets.mac(0x77), 600, tag)[:596]),
        (everyone, packets.ptp_event_udp(packets.mac(0x77), tag, 0, 0x4000)),
        (1 << 6, packets.test_frame(station(6), packets.mac(0x77), 9216, tag)[:9212]),
        # The CPU bit of the map is ignored
        ((1 << 8) | (1 << 2), packets.ptp_event_ethernet(packets.mac(0x77), tag, 2)),
    )
    for port_map, body in injects:
        stimulus.inject(cycle, port_map, body)
        cycle += 3000

    # The CPU stops reading while PTP copies keep coming from two ports and unicast
    # traffic runs between others; copies past the page limit are dropped and counted
    stall = cycle
    stimulus.cpu_ready(0, cycle=stall)
    step = 0
    while cycle < stall + STALL:
        for ingress in (0, 4):
            data = packets.ptp_event_udp(source(ingress), tag, step % 4, step, length=600)
            stimulus.frame(ingress, cycle + (0 if ingress == 0 else 60), data, cpu_must=False)
            tag += 1
        stimulus.frame(2, cycle + 20, packets.test_frame(station(3), source(2), 256, tag))
        stimulus.frame(6, cycle + 90, packets.test_frame(station(7), source(6), 256, tag))
        tag += 2
        if step % 10 == 5:
            stimulus.inject(cycle, 1 << 1, packets.test_frame(station(1), packets.mac(0x77), 200,
                                                             tag)[:196])
        step += 1
        cycle += SPACING
    stimulus.cpu_ready(100, cycle=stall + STALL + 2000)
    # The CPU reads again for 10,000 cycles before the counters are read
    stimulus.read_counters(range(9), ("drop_cpu_limit", "drop_admission"),
                           cycle=stall + STALL + 12000)
    stimulus.notes["cpu_drained_before_counters"] = True
    stimulus.read_counters(range(8), ("tx_frames",))
    stimulus.drain = 4000
    return stimulus
