"""PTP messages that the egress must leave uncorrected, to egresses with correction on and off."""

import os
import struct
import subprocess
import tempfile

from scapy.contrib.ptp_v2 import PTP
from scapy.layers.inet import IP, UDP

from common import SPEED_10G, configure, frame_cycles, new_case, source
from model import ethernet as eth
from model import packets

PTP_GROUP = 0xE0000181
# Ingress, VID and its two egresses: PTP correction on, then off
PATHS = ((0, 10, 1, 2), (4, 11, 5, 6))
# Follow_Up, Delay_Resp, Pdelay_Resp_Follow_Up, Announce, Signaling and Management
GENERAL_LENGTH = {8: 44, 9: 54, 10: 54, 11: 64, 12: 44, 13: 54}
MANAGEMENT = 13
# A management TLV (type 1, length 2) asking for NULL_PTP_MANAGEMENT
NULL_MANAGEMENT = bytes.fromhex("000100020000")
EVENT_LENGTH = packets.PTP_MESSAGE_LENGTH
UDP_GENERAL = 320


def message(kind, tag, correction, version=2):
    length = GENERAL_LENGTH.get(kind) or EVENT_LENGTH[kind]
    raw = bytes(PTP(messageType=kind, version=version, messageLength=length,
                    correctionField=correction & 0xFFFFFFFFFFFFFFFF, sequenceId=tag & 0xFFFF))
    if kind == MANAGEMENT:
        raw = raw[:48] + bytes(48 - len(raw[:48])) + NULL_MANAGEMENT
    return raw + bytes(length - len(raw))


def over_ethernet(sa, vid, body, length):
    raw = bytes(packets.ethernet(packets.PTP_MAC, sa, vid, 0x88F7)) + body
    return raw + bytes(max(length - 4 - len(raw), 0))


def over_udp(sa, vid, body, dport, length):
    head = packets.ethernet(packets.group_mac(PTP_GROUP), sa, vid) / \
        IP(src="10.0.0.9", dst=packets.PTP_IP, ttl=1) / UDP(sport=dport, dport=dport)
    extra = max(length - 4 - len(bytes(head)) - len(body), 0)
    return bytes(head / (body + bytes(extra)))


def plan(rng):
    """(transport, message type, versionPTP, UDP port) of every message sent on each path."""
    messages = []
    for kind in GENERAL_LENGTH:
        messages.append(("ethernet", kind, 2, None))
        messages.append(("udp", kind, 2, UDP_GENERAL))
    # A general message sent to the event port, and event messages that are not PTPv2 or
    # not sent to the event port, are not event messages either
    messages.append(("udp", rng.choice(tuple(GENERAL_LENGTH)), 2, 319))
    messages.append(("udp", 0, 2, UDP_GENERAL))
    messages.append(("ethernet", 1, 1, None))
    messages.append(("udp", 0, 1, 319))
    # Event messages, which the egress with correction off must also leave alone
    for kind in EVENT_LENGTH:
        messages.append(("ethernet", kind, 2, None))
        messages.append(("udp", kind, 2, 319))
    return messages


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("ptp_general", 8, seed, speeds)
    per_port = {}
    for ingress, vid, on, off in PATHS:
        per_port[ingress] = {"vid": vid}
        per_port[on] = {"ptp": 1, "trailer": 1 + ingress % 2}
        per_port[off] = {"ptp": 0, "trailer": ingress % 2}
    configure(stimulus, per_port=per_port)
    for ingress, vid, on, off in PATHS:
        members = (1 << ingress) | (1 << on) | (1 << off)
        stimulus.vlan_write(vid, members, 0)
        stimulus.mc_insert(vid, PTP_GROUP, (1 << on) | (1 << off))
    stimulus.go()

    tag = 0
    cycle = 20
    for ingress, vid, _, _ in PATHS:
        for transport, kind, version, dport in plan(rng):
            for tagged in (False, True):
                for lane in (0, 8):
                    correction = rng.choice((0, 0x10000, -0x2345, rng.getrandbits(48)))
                    body = message(kind, tag, correction, version)
                    length = rng.choice((64, 64, 90, 200))
                    if transport == "ethernet":
                        data = over_ethernet(source(ingress), vid if tagged else None, body,
                                             length)
                    else:
                        data = over_udp(source(ingress), vid if tagged else None, body, dport,
                                        length)
                    stimulus.frame(ingress, cycle, data, lane=lane)
                    tag += 1
                    cycle += frame_cycles(len(data) + 20, SPEED_10G) + 60
    return stimulus


def ptp_offset(frame):
    """Offset of the PTP header behind Ethernet or UDP/IPv4, tagged or not."""
    start = 16 if frame[12:14] == b"\x81\x00" else 12
    if frame[start:start + 2] == b"\x88\xf7":
        return start + 2
    return start + 2 + 4 * (frame[start + 2] & 0x0F) + 8


def check(tally, expected, log, matcher, scenario):
    """tshark decodes every copy's messageType, sequenceId and correctionField, and a message
    the egress must not correct leaves with the correctionField it came in with."""
    copies = [(copy, frame) for copy, frame in matcher.matched if not frame.error]
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "ptp.pcap")
        with open(path, "wb") as handle:
            handle.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 1))
            for index, (_, frame) in enumerate(copies):
                handle.write(struct.pack("<IIII", index, 0, len(frame.data), len(frame.data)))
                handle.write(frame.data)
        fields = ("ptp.v2.versionptp", "ptp.v2.messagetype", "ptp.v2.sequenceid",
                  "ptp.v2.correction.ns", "ptp.v2.correction.subns")
        command = ["tshark", "-r", path, "-o", "eth.fcs:Always", "-T", "fields",
                   "-E", "separator=;"]
        for field in fields:
            command += ["-e", field]
        try:
            result = subprocess.run(command, capture_output=True, text=True, timeout=300)
        except (OSError, subprocess.TimeoutExpired) as error:
            tally.check("ptp-fields", False, f"tshark did not run: {error}")
            return
    rows = [line.split(";") for line in result.stdout.splitlines()]
    tally.check("ptp-fields", result.returncode == 0 and len(rows) == len(copies),
                f"tshark exit {result.returncode}, {len(rows)} rows for {len(copies)} frames")
    for row, (copy, frame) in zip(rows, copies):
        original = bytes.fromhex(expected.frames[copy.frame_id]["data"])
        offset = ptp_offset(original)
        version = original[offset + 1] & 0x0F
        kind = original[offset] & 0x0F
        sequence = struct.unpack_from(">H", original, offset + 30)[0]
        correction = struct.unpack_from(">q", original, offset + 8)[0]
        if version != 2 and not any(row):
            # tshark reads a version 1 message over UDP with its own version 1 fields
            continue
        if len(row) != len(fields) or "" in row or int(row[0]) != version:
            tally.check("ptp-fields", False, f"frame {copy.frame_id}: tshark row {row}")
            continue
        tally.check("ptp-fields", (int(row[1], 0), int(row[2], 0)) == (kind, sequence),
                    f"frame {copy.frame_id} on port {frame.port}: messageType and sequenceId "
                    f"{row[1]} {row[2]}, sent {kind} {sequence}")
        corrected = copy.ptp and eth.ptp_correctable(original)
        if not corrected:
            decoded = int(row[3]) * 65536 + round(float(row[4]) * 65536)
            tally.check("ptp-fields", decoded == correction,
                        f"frame {copy.frame_id} on port {frame.port}: correctionField "
                        f"{decoded:#x} left the egress, {correction:#x} came in")
