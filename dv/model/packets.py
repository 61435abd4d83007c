"""Test frames built with scapy; lengths include the 4-byte FCS the stimulus appends."""

import struct

from scapy.contrib.igmp import IGMP
from scapy.contrib.ptp_v2 import PTP
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether

ETHERTYPE_TEST = 0x88B5
PTP_MAC = "01:1b:19:00:00:00"
PTP_IP = "224.0.1.129"


def mac(index, prefix=0x02):
    return ":".join(f"{byte:02x}" for byte in struct.pack(">BBI", prefix, 0, index))


def mac_bytes(text):
    return bytes(int(part, 16) for part in text.split(":"))


def group_mac(group):
    return "01:00:5e:{:02x}:{:02x}:{:02x}".format((group >> 16) & 0x7F, (group >> 8) & 0xFF,
                                                  group & 0xFF)


def ip_text(value):
    return ".".join(str((value >> shift) & 0xFF) for shift in (24, 16, 8, 0))


def ethernet(da, sa, vid=None, ethertype=None):
    layer = Ether(dst=da, src=sa)
    if vid is not None:
        layer = layer / Dot1Q(vlan=vid)
    if ethertype is not None:
        if vid is not None:
            layer[Dot1Q].type = ethertype
        else:
            layer.type = ethertype
    return layer


def fill(packet, length, tag):
    """Pad a packet with a tagged payload to length bytes including the FCS."""
    head = bytes(packet)
    room = length - 4 - len(head)
    marker = struct.pack(">I", tag)
    payload = (marker * (room // 4 + 1))[:max(room, 0)]
    return head + payload


def test_frame(da, sa, length, tag, vid=None):
    return fill(ethernet(da, sa, vid, ETHERTYPE_TEST), length, tag)


def udp_frame(da, sa, destination, length, tag, vid=None, source="10.0.0.1", dport=5000):
    head = ethernet(da, sa, vid) / IP(src=source, dst=destination, ttl=8)
    overhead = len(bytes(head / UDP()))
    room = max(length - 4 - overhead, 0)
    payload = (struct.pack(">I", tag) * (room // 4 + 1))[:room]
    return bytes(head / UDP(sport=4000, dport=dport) / payload)


def multicast_frame(group, sa, length, tag, vid=None):
    return udp_frame(group_mac(group), sa, ip_text(group), length, tag, vid)


def ptp_sync_ethernet(sa, tag, correction=0, vid=None, length=None):
    packet = ethernet(PTP_MAC, sa, vid, 0x88F7) / PTP(
        messageType=0, messageLength=44, correctionField=correction & 0xFFFFFFFFFFFFFFFF,
        sequenceId=tag & 0xFFFF)
    raw = bytes(packet)
    return raw + bytes(max((length or 64) - 4 - len(raw), 0))


def ptp_sync_udp(sa, tag, correction=0, vid=None, length=None, message_type=0):
    ptp = PTP(messageType=message_type, messageLength=44,
              correctionField=correction & 0xFFFFFFFFFFFFFFFF, sequenceId=tag & 0xFFFF)
    packet = ethernet("01:00:5e:00:01:81", sa, vid) / IP(src="10.0.0.9", dst=PTP_IP, ttl=1) / \
        UDP(sport=319, dport=319) / ptp
    raw = bytes(packet)
    if length and length - 4 > len(raw):
        # Pad inside UDP so the checksum covers it
        extra = length - 4 - len(raw)
        packet = ethernet("01:00:5e:00:01:81", sa, vid) / IP(src="10.0.0.9", dst=PTP_IP, ttl=1) / \
            UDP(sport=319, dport=319) / ptp / bytes(extra)
        raw = bytes(packet)
    return raw


def igmp_report(sa, group, tag, vid=None):
    packet = ethernet(group_mac(group), sa, vid) / IP(src="10.0.0.5", dst=ip_text(group), ttl=1) / \
        IGMP(type=0x16, gaddr=ip_text(group))
    return fill(packet, 64, tag)


# messageLength of Sync, Delay_Req, Pdelay_Req and Pdelay_Resp
PTP_MESSAGE_LENGTH = {0: 44, 1: 44, 2: 54, 3: 54}


def ptp_message(message_type, tag, correction):
    length = PTP_MESSAGE_LENGTH[message_type]
    raw = bytes(PTP(messageType=message_type, messageLength=length,
                    correctionField=correction & 0xFFFFFFFFFFFFFFFF, sequenceId=tag & 0xFFFF))
    return raw + bytes(length - len(raw))


def ptp_event_ethernet(sa, tag, message_type, correction=0, vid=None, length=None):
    """PTPv2 event message over Ethernet, zero-padded to length bytes with the FCS."""
    raw = bytes(ethernet(PTP_MAC, sa, vid, 0x88F7)) + ptp_message(message_type, tag, correction)
    return raw + bytes(max((length or 64) - 4 - len(raw), 0))


def ptp_event_udp(sa, tag, message_type, correction=0, vid=None, length=None, checksum=None):
    """PTPv2 event message over UDP/IPv4, padded inside UDP so the checksum covers it.

    A checksum of 0 sends the message without a UDP checksum.
    """
    message = ptp_message(message_type, tag, correction)
    head = ethernet("01:00:5e:00:01:81", sa, vid) / IP(src="10.0.0.9", dst=PTP_IP, ttl=1) / \
        UDP(sport=319, dport=319, chksum=checksum)
    extra = max((length or 0) - 4 - len(bytes(head)) - len(message), 0)
    return bytes(head / (message + bytes(extra)))
