"""Frame-level edits of the egress path: FCS, untagging, PTP correction and trailer."""

import struct
import zlib

TPID_VLAN = 0x8100
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_PTP = 0x88F7
UDP_PORT_PTP_EVENT = 319
IP_PROTO_UDP = 17
IP_PROTO_IGMP = 2
PTP_EVENT_TYPES = (0, 1, 2, 3)
MIN_BODY = 60
FRAME_MIN = 64
PARSE_WINDOW = 48
CORRECTION_END = 16
CORRECTION_WINDOW = 64


def fcs(body):
    return struct.pack("<I", zlib.crc32(body) & 0xFFFFFFFF)


def fcs_ok(frame):
    return len(frame) >= 4 and fcs(frame[:-4]) == frame[-4:]


def with_fcs(body):
    return bytes(body) + fcs(body)


def stomp(body):
    value = zlib.crc32(body) ^ 0xFFFFFFFF
    return bytes(body) + struct.pack("<I", value & 0xFFFFFFFF)


class Parsed:
    """Header fields the switch can see in the first three words."""

    def __init__(self, frame):
        self.tagged = False
        self.vid = 0
        self.ethertype = None
        self.l3 = None
        self.ipv4 = False
        self.ip_proto = None
        self.ip_dst = None
        self.udp_dport = None
        self.udp_offset = None
        self.igmp = False
        self.ptp_offset = None
        self.ptp_event = False
        self.da = bytes(frame[0:6])
        self.sa = bytes(frame[6:12])
        if len(frame) < 14:
            return
        # A field that a runt ends before is as absent as one past the parse window
        window = min(PARSE_WINDOW, len(frame))
        offset = 12
        ethertype = struct.unpack_from(">H", frame, offset)[0]
        if ethertype == TPID_VLAN and len(frame) >= 18:
            self.tagged = True
            self.vid = struct.unpack_from(">H", frame, 14)[0] & 0xFFF
            offset = 16
            ethertype = struct.unpack_from(">H", frame, offset)[0]
        self.ethertype = ethertype
        self.l3 = offset + 2

        if ethertype == ETHERTYPE_PTP:
            if self.l3 < window:
                self.ptp_offset = self.l3
                self.ptp_event = (frame[self.l3] & 0x0F) in PTP_EVENT_TYPES
            return
        if ethertype != ETHERTYPE_IPV4 or self.l3 + 20 > window:
            return
        version_ihl = frame[self.l3]
        if version_ihl >> 4 != 4 or version_ihl & 0xF < 5:
            return
        self.ipv4 = True
        self.ip_proto = frame[self.l3 + 9]
        self.ip_dst = struct.unpack_from(">I", frame, self.l3 + 16)[0]
        l4 = self.l3 + 4 * (version_ihl & 0xF)
        if self.ip_proto == IP_PROTO_IGMP:
            self.igmp = True
        elif self.ip_proto == IP_PROTO_UDP and l4 + 4 <= window:
            self.udp_offset = l4
            self.udp_dport = struct.unpack_from(">H", frame, l4 + 2)[0]
            if self.udp_dport == UDP_PORT_PTP_EVENT and l4 + 8 < window:
                self.ptp_offset = l4 + 8
                self.ptp_event = (frame[l4 + 8] & 0x0F) in PTP_EVENT_TYPES

    @property
    def multicast(self):
        return bool(self.da[:1]) and bool(self.da[0] & 1)

    @property
    def broadcast(self):
        return self.da == b"\xff" * 6

    @property
    def ipv4_multicast(self):
        return self.ipv4 and self.da[:3] == b"\x01\x00\x5e" and (self.ip_dst >> 28) == 0xE


def untag(body):
    return bytes(body[:12]) + bytes(body[16:])


def pad(body, length=MIN_BODY):
    if len(body) < length:
        return bytes(body) + bytes(length - len(body))
    return bytes(body)


def ptp_correctable(frame):
    """Event message whose correctionField ends within the first 64 received bytes."""
    parsed = Parsed(frame)
    if not parsed.ptp_event or parsed.ptp_offset + CORRECTION_END > len(frame):
        return False
    version = frame[parsed.ptp_offset + 1] & 0x0F
    return version == 2 and parsed.ptp_offset + CORRECTION_END <= CORRECTION_WINDOW


def ones_add(a, b):
    total = a + b
    return (total & 0xFFFF) + (total >> 16)


def checksum_update(old_checksum, old_bytes, new_bytes):
    """Incremental one's complement update (RFC 1624, equation 3)."""
    value = (~old_checksum) & 0xFFFF
    for index in range(0, len(old_bytes), 2):
        old_word = struct.unpack_from(">H", old_bytes, index)[0]
        new_word = struct.unpack_from(">H", new_bytes, index)[0]
        value = ones_add(value, (~old_word) & 0xFFFF)
        value = ones_add(value, new_word)
    return (~value) & 0xFFFF


def correct_ptp(body, residence):
    """Add residence time (2^-16 ns) to correctionField of a PTP event message."""
    parsed = Parsed(body)
    if not parsed.ptp_event or parsed.ptp_offset + 16 > len(body):
        return bytes(body)
    frame = bytearray(body)
    field = parsed.ptp_offset + 8
    old = bytes(frame[field:field + 8])
    value = (struct.unpack(">q", old)[0] + residence) & 0xFFFFFFFFFFFFFFFF
    new = struct.pack(">Q", value)
    frame[field:field + 8] = new
    if parsed.udp_offset is not None:
        checksum_at = parsed.udp_offset + 6
        old_checksum = struct.unpack_from(">H", frame, checksum_at)[0]
        if old_checksum != 0:
            struct.pack_into(">H", frame, checksum_at,
                             checksum_update(old_checksum, old, new))
    return bytes(frame)


def trailer(stamp, device_id, ingress_port):
    seconds, nanoseconds, fraction = stamp
    return struct.pack(">IIHBB", seconds & 0xFFFFFFFF, nanoseconds, fraction,
                       device_id & 0xFF, ingress_port & 0xFF)


def udp_checksum_full(frame):
    """Checksum of an IPv4/UDP frame computed from scratch, for self-tests."""
    parsed = Parsed(frame)
    l3 = parsed.l3
    l4 = parsed.udp_offset
    udp_length = struct.unpack_from(">H", frame, l4 + 4)[0]
    segment = bytearray(frame[l4:l4 + udp_length])
    segment[6:8] = b"\x00\x00"
    pseudo = bytes(frame[l3 + 12:l3 + 20]) + struct.pack(">BBH", 0, IP_PROTO_UDP, udp_length)
    data = pseudo + bytes(segment)
    if len(data) % 2:
        data += b"\x00"
    value = 0
    for index in range(0, len(data), 2):
        value = ones_add(value, struct.unpack_from(">H", data, index)[0])
    value = (~value) & 0xFFFF
    return value or 0xFFFF
