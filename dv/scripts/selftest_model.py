#!/usr/bin/env python3
"""Self-test of the reference model and of the pcap and tshark path, without the design."""

import os
import struct
import subprocess
import sys

import tempfile
import zlib

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from scapy.layers.inet import UDP  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402

from model import ethernet as eth  # noqa: E402
from model import packets  # noqa: E402
from model import registers as reg  # noqa: E402
from model import timebase as tb  # noqa: E402
from model.runlog import TxFrame  # noqa: E402
from model.switch import Switch  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_top import Tally, write_pcap  # noqa: E402


def check_fcs(tally):
    tally.check("fcs", zlib.crc32(b"123456789") == 0xCBF43926)
    frame = eth.with_fcs(bytes(range(60)))
    tally.check("fcs", frame[-4:] == struct.pack("<I", zlib.crc32(bytes(range(60)))))
    tally.check("fcs", eth.fcs_ok(frame))
    scapy_fcs = Ether(frame[:-4])
    tally.check("fcs", bytes(scapy_fcs) == frame[:-4])
    stomped = eth.stomp(bytes(range(60)))
    tally.check("fcs", not eth.fcs_ok(stomped) and stomped[:-4] == frame[:-4])


def check_untag(tally):
    tagged = packets.test_frame("02:00:00:00:00:01", "02:00:00:00:00:02", 64, 7, vid=5)
    tally.check("untag", len(tagged) == 60 and eth.Parsed(tagged).vid == 5)
    body = eth.pad(eth.untag(tagged))
    tally.check("untag", len(eth.with_fcs(body)) == 64, "untagged 64-byte frame leaves as 64")
    tally.check("untag", body[12:14] == struct.pack(">H", packets.ETHERTYPE_TEST))
    tally.check("untag", body[56:] == bytes(4), "padding is zero")


def check_ptp(tally):
    for vid in (None, 9):
        frame = packets.ptp_sync_udp("02:00:00:00:00:03", 5, correction=0x12345, vid=vid)
        parsed = eth.Parsed(frame)
        tally.check("ptp", parsed.ptp_event and parsed.udp_dport == 319)
        corrected = eth.correct_ptp(frame, 0x7FFF_0001_2345)
        field = parsed.ptp_offset + 8
        value = struct.unpack_from(">q", corrected, field)[0]
        tally.check("ptp", value == 0x12345 + 0x7FFF_0001_2345)
        stored = struct.unpack_from(">H", corrected, parsed.udp_offset + 6)[0]
        tally.check("ptp", stored == eth.udp_checksum_full(corrected),
                    "incremental UDP checksum equals a full recomputation")
        again = Ether(corrected)
        del again[UDP].chksum
        tally.check("ptp", struct.unpack(">H", bytes(again)[parsed.udp_offset + 6:
                                                            parsed.udp_offset + 8])[0] == stored,
                    "scapy agrees on the UDP checksum")
        frame = packets.ptp_sync_ethernet("02:00:00:00:00:03", 6, correction=-5, vid=vid)
        corrected = eth.correct_ptp(frame, 100)
        value = struct.unpack_from(">q", corrected, eth.Parsed(frame).ptp_offset + 8)[0]
        tally.check("ptp", value == 95)
    follow_up = packets.ptp_sync_udp("02:00:00:00:00:03", 5, message_type=8)
    tally.check("ptp", eth.correct_ptp(follow_up, 1000) == follow_up, "general message untouched")


def check_time(tally):
    base = tb.TimeBase(0)
    tally.check("time", base.raw(1) == (3 << 32) + 0x1A6031A6)
    cycles = 322_265_625
    seconds, nanoseconds, _ = tb.split_units(base.stamp_units(cycles))
    tally.check("time", seconds == 1 or (seconds == 0 and nanoseconds > 999_999_990),
                f"one second of cycles gives {seconds} s {nanoseconds} ns")
    tally.check("time", abs(base.raw(cycles) / 2**32 - 1e9) < 1.0,
                "3.103030303 ns increment keeps the second within a nanosecond")
    tod, fr = tb.port_stamp(base, 10, True, tb.SPEED_10G, (2 << 16) | 5)
    tally.check("time", tod == base.stamp_units(10) + 419430 + (2 << 16) + 5 and fr == tod)
    for speed, count in ((0, 8), (1, 20)):
        valid = sum(tb.pattern_valid(cycle, speed, 3) for cycle in range(33 * 10))
        tally.check("pattern", valid == count * 10)
        gaps = [cycle for cycle in range(66) if tb.pattern_valid(cycle, speed)]
        spread = max(b - a for a, b in zip(gaps, gaps[1:]))
        tally.check("pattern", spread <= (5 if speed == 0 else 2))


def check_forwarding(tally):
    switch = Switch(8)
    switch.write(reg.TBL_VID, 1)
    switch.write(reg.TBL_KEY_LO, 0x00000001)
    switch.write(reg.TBL_KEY_HI, 0x0200)
    switch.write(reg.TBL_PORT, 3)
    switch.write(reg.TBL_CMD, reg.TBL_OP_INSERT | (reg.TBL_UC << 4))
    frame = eth.with_fcs(packets.test_frame("02:00:00:00:00:01", "02:00:00:00:00:09", 64, 1))
    decision = switch.forward(0, frame)
    tally.check("forward", decision["map"] == 1 << 3, f"unicast hit {decision['map']:x}")
    miss = eth.with_fcs(packets.test_frame("02:00:00:00:00:07", "02:00:00:00:00:09", 64, 1))
    tally.check("forward", switch.forward(0, miss)["map"] == 0x1FE, "flood to members but ingress")
    igmp = eth.with_fcs(packets.igmp_report("02:00:00:00:00:09", 0xE0000105, 1))
    decision = switch.forward(2, igmp)
    tally.check("forward", decision["map"] == 1 << 8 and decision["reason"] == 4, "IGMP trap")
    switch.write(reg.port_reg(2, reg.PORT_VID), 9)
    switch.write(reg.COMMIT, 1)
    tally.check("forward", switch.forward(2, miss)["drop"] == "vlan", "port outside VLAN 9")


def check_tshark(tally):
    frames = []
    udp = eth.correct_ptp(packets.ptp_sync_udp("02:00:00:00:00:03", 5, correction=0x10000), 0x20000)
    frames.append(eth.with_fcs(udp))
    ptp = eth.correct_ptp(packets.ptp_sync_ethernet("02:00:00:00:00:03", 6), 0x30000)
    frames.append(eth.with_fcs(ptp + eth.trailer((1, 2, 3), 4, 5)))
    frames.append(eth.stomp(packets.test_frame("02:00:00:00:00:01", "02:00:00:00:00:02", 100, 3)))
    records = [TxFrame(0, index, 0, 12, 2 if index == 2 else 0, 1, data)
               for index, data in enumerate(frames)]
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "model.pcap")
        write_pcap(path, records)
        result = subprocess.run(
            ["tshark", "-r", path, "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE",
             "-o", "udp.check_checksum:TRUE", "-T", "fields", "-E", "separator=;",
             "-e", "eth.fcs.status", "-e", "udp.checksum.status", "-e", "ptp.v2.correction.ns"],
            capture_output=True, text=True)
    rows = [line.split(";") for line in result.stdout.splitlines()]
    tally.check("tshark", result.returncode == 0 and len(rows) == 3, result.stderr[:300])
    if len(rows) == 3:
        tally.check("tshark", rows[0] == ["1", "1", "3"], f"UDP Sync row {rows[0]}")
        tally.check("tshark", rows[1][0] == "1" and rows[1][2] == "3", f"Ethernet Sync {rows[1]}")
        tally.check("tshark", rows[2][0] == "0", f"stomped frame row {rows[2]}")


def main():
    tally = Tally()
    check_fcs(tally)
    check_untag(tally)
    check_ptp(tally)
    check_time(tally)
    check_forwarding(tally)
    check_tshark(tally)
    print(f"model-selftest: {tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
