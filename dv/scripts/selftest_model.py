#!/usr/bin/env python3
"""Self-test of the reference model and of the pcap and tshark path, without the design."""

import contextlib
import io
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
from model.switch import Copy, Switch  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_top import Tally, check_wire, write_pcap  # noqa: E402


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


def check_verdict(tally):
    switch = Switch(8)
    long_frame = eth.with_fcs(packets.test_frame("02:00:00:00:00:01", "02:00:00:00:00:02", 2000,
                                                 1))
    tally.check("verdict", switch.verdict(0, long_frame, 20)[0] == "code", "code ahead of oversize")
    tally.check("verdict", switch.verdict(0, long_frame, -1)[0] == "oversize")
    short = eth.with_fcs(bytes(50))
    tally.check("verdict", switch.verdict(0, short, 3)[0] == "code", "code ahead of runt")
    tally.check("verdict", switch.verdict(0, short[:-1] + b"\x00", -1)[0] == "runt",
                "runt ahead of FCS")
    switch.write(reg.port_reg(1, reg.PORT_MTU), 12)
    tally.check("verdict", switch.shadow[1][reg.PORT_MTU] == 64, "MTU write below 64")
    switch.write(reg.port_reg(1, reg.PORT_MTU), 12000)
    tally.check("verdict", switch.shadow[1][reg.PORT_MTU] == 9216, "MTU write above 9,216")


def check_untag_trailer(tally):
    tagged = packets.test_frame("02:00:00:00:00:01", "02:00:00:00:00:02", 64, 7, vid=5)
    body = eth.untag(tagged)
    base = tb.TimeBase(0)
    for mode, length in ((0, 64), (1, 76), (2, 72)):
        copy = Copy(body=body, orig_fcs=eth.fcs(tagged), trailer=mode, ptp=0, tx_comp=0,
                    egress_speed=1, ingress_speed=1, rx_comp=0, sof_cycle=5, sof_lane8=False,
                    device_id=3, ingress=2, untagged=True)
        rendered = copy.render(base, 30, False)
        tally.check("untag", len(rendered) == length and rendered[:56] == body,
                    f"trailer mode {mode} gives {len(rendered)} bytes, expected {length}")
    runt = Copy(body=bytes(56), orig_fcs=bytes(4), trailer=0, ptp=0, stomp=True)
    tally.check("untag", len(runt.render(base, 30, False)) == 60, "a runt is never padded")


def ten_gig_switch():
    switch = Switch(8)
    for port in range(9):
        switch.write(reg.port_reg(port, reg.PORT_CFG), 0x22)
    switch.write(reg.COMMIT, 1)
    switch.write(reg.TBL_VID, 1)
    switch.write(reg.TBL_KEY_LO, 0xEF000005)
    switch.write(reg.TBL_MAP_LO, 0x18)
    switch.write(reg.TBL_CMD, reg.TBL_OP_INSERT | (reg.TBL_MC << 4))
    return switch


def receive(switch, frame):
    record = {"id": 1, "port": 0, "data": eth.with_fcs(frame).hex(), "code_error": -1}
    return switch.receive(record, 1000, False, 1030)


def check_early(tally):
    result = receive(ten_gig_switch(), packets.multicast_frame(0xEF000005, "02:00:00:00:00:09",
                                                               64, 1))
    fast = sorted(copy.egress for copy in result["copies"]
                  if copy.fixed_cycle is not None and not copy.stomp)
    tally.check("early", fast == [3, 4], f"10G group 239.0.0.5 fast copies {fast}")
    result = receive(ten_gig_switch(), packets.multicast_frame(0xE000006B, "02:00:00:00:00:09",
                                                               64, 1))
    fast = sorted(copy.egress for copy in result["copies"] if copy.fixed_cycle is not None)
    tally.check("early", fast == list(range(1, 8)), f"10G flood to 224.0.0.107 fast {fast}")
    result = receive(ten_gig_switch(), packets.igmp_report("02:00:00:00:00:09", 0xEF000005, 1))
    stomped = sorted(copy.egress for copy in result["copies"]
                     if copy.stomp and copy.fixed_cycle is not None)
    tally.check("early", stomped == [3, 4] and len(result["copies"]) == 2
                and result["cpu"] is not None, f"10G IGMP to 239.0.0.5 stomps {stomped}")
    sync = bytearray(packets.ptp_sync_udp("02:00:00:00:00:03", 5, vid=4))
    tally.check("ptp", eth.ptp_correctable(bytes(sync)))
    sync[eth.Parsed(bytes(sync)).ptp_offset + 1] = 1
    tally.check("ptp", not eth.ptp_correctable(bytes(sync)), "versionPTP 1 is not corrected")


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


def check_gap_rule(tally):
    """The gap check takes the deficit idle pattern and fails any gap below d + 5."""
    class Quiet:
        port_windows = []
        block_windows = []

        @staticmethod
        def touches_reset(*_):
            return False

    class Log:
        violations = []

    def failures(gaps):
        log = Log()
        log.tx = [TxFrame(0, 40 * index, 0, gap, 0, 1, eth.with_fcs(bytes(60)))
                  for index, gap in enumerate(gaps)]
        inner = Tally()
        with contextlib.redirect_stdout(io.StringIO()):
            check_wire(inner, Quiet(), log)
        return inner.groups.get("gap", (0, 0))

    tally.check("gap", failures([100000, 5, 12, 19, 8, 16, 12, 9, 15]) == (8, 0))
    tally.check("gap", failures([100000, 5, 11])[1] == 1, "gap 11 after a deficit of 7")
    tally.check("gap", failures([100000, 4])[1] == 1, "gap of 4 bytes")


def check_head_wait(tally):
    """The head wait check passes a copy within the bound and fails one past it."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests",
                                    "cases"))
    import head_wait

    scenario = {"num_ports": 4, "pcs": {str(port): {"speed": 1} for port in range(4)}}
    bound = head_wait.cycle_bound(4, head_wait.grant_release(64, {0: 1}))

    class Matcher:
        def __init__(self, wait):
            copy = Copy(frame_id=0, ingress=0, egress=1, mc_class=False, sof_cycle=100,
                        ingress_speed=tb.SPEED_25G)
            self.matched = [(copy, TxFrame(1, 100 + tb.L_LAUNCH[1] + wait, 0, 12, 0, 1, b""))]

    for wait, failures in ((bound, 0), (bound + 1, 1)):
        inner = Tally()
        with contextlib.redirect_stdout(io.StringIO()):
            head_wait.check_bound(inner, Matcher(wait), scenario, 64)
        tally.check("head-wait", inner.failed == failures, f"wait {wait} against bound {bound}")


def main():
    tally = Tally()
    check_fcs(tally)
    check_untag(tally)
    check_ptp(tally)
    check_time(tally)
    check_forwarding(tally)
    check_verdict(tally)
    check_untag_trailer(tally)
    check_early(tally)
    check_tshark(tally)
    check_gap_rule(tally)
    check_head_wait(tally)
    print(f"model-selftest: {tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
