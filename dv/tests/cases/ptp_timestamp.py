"""PTP event messages over UDP and Ethernet with one-step correction and trailers, both speeds."""

from scapy.layers.inet import IP, UDP, IPOption_NOP

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

PTP_GROUP = 0xE0000181
VLAN_KEEP = 30
TRAILERS = {1: 1, 2: 2, 3: 0, 5: 1, 6: 2, 7: 0}


def udp_with_options(sa, tag, correction, vid):
    """Sync over UDP behind a six-word IPv4 header: its correctionField ends at byte 62
    untagged, inside the 64 bytes the egress corrects, and at byte 66 tagged, outside."""
    head = packets.ethernet("01:00:5e:00:01:81", sa, vid) / \
        IP(src="10.0.0.9", dst=packets.PTP_IP, ttl=1, options=[IPOption_NOP()] * 4) / \
        UDP(sport=319, dport=319)
    return bytes(head / packets.ptp_message(0, tag, correction))


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("ptp_timestamp", 8, seed, speeds)
    per_port = {port: {"trailer": mode} for port, mode in TRAILERS.items()}
    per_port[0] = {"rx_comp": 0x00018000}
    per_port[4] = {"rx_comp": 0x00030001}
    per_port[2]["tx_comp"] = 0x00020000
    per_port[6]["tx_comp"] = 0x0001C000
    configure(stimulus, ptp=1, mtu=9216, per_port=per_port)
    stimulus.write(reg.DEVICE_ID, 0x5A)
    everyone = (1 << 9) - 1
    stimulus.vlan_write(VLAN_KEEP, everyone, 0)
    for vid in (1, VLAN_KEEP):
        stimulus.mc_insert(vid, PTP_GROUP, 0b11101110)
        stimulus.uc_insert(vid, packets.mac_bytes(station(1)), 1)
        stimulus.uc_insert(vid, packets.mac_bytes(station(5)), 5)
    stimulus.go()

    tag = 0
    cycle = 20
    for ingress in (0, 4):
        for kind in ("udp", "ethernet", "plain", "udp-long", "udp-options"):
            # Every event message type on both lanes for the short PTP kinds
            messages = (0, 1, 2, 3) if kind in ("udp", "ethernet") else (None,)
            for message in messages:
                for vid in (None, 1, VLAN_KEEP):
                    for lane in (0, 8):
                        correction = rng.choice((0, 0x10000, -0x2345, 0x7FFF0000))
                        if kind == "udp":
                            # Some messages carry no UDP checksum, which must stay zero
                            checksum = 0 if lane == 8 and vid == VLAN_KEEP else None
                            data = packets.ptp_event_udp(source(ingress), tag, message,
                                                         correction, vid=vid, checksum=checksum)
                        elif kind == "udp-long":
                            data = packets.ptp_event_udp(source(ingress), tag, tag % 4,
                                                         correction, vid=vid, length=1200)
                        elif kind == "udp-options":
                            data = udp_with_options(source(ingress), tag, correction, vid)
                        elif kind == "ethernet":
                            data = packets.ptp_event_ethernet(source(ingress), tag, message,
                                                              correction, vid=vid)
                        else:
                            egress = 1 if ingress == 0 else 5
                            data = packets.test_frame(station(egress), source(ingress), 300, tag,
                                                      vid=vid)
                        stimulus.frame(ingress, cycle, data, lane=lane)
                        tag += 1
                        # Leave every egress idle again, 25G copies of 10G frames included
                        cycle += 2 * frame_cycles(len(data) + 30, SPEED_10G) + 80
    return stimulus
