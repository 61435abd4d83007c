"""Steps, adjusts, increment changes, seconds rollovers and both 1PPS pins under PTP traffic."""

from common import SPEED_10G, configure, new_case, source
from model import packets
from model import registers as reg

PTP_GROUP = 0xE0000181
VLAN_KEEP = 30
EGRESS_MAP = 0b11101110
TRAILERS = {1: 1, 2: 2, 3: 0, 5: 2, 6: 1, 7: 1}
SLOT = 1000
FIRST_SLOT = 700
LONG = 900
PULSE_WIDE = 1000
SECONDS = 0x1_FFFF_FFFF

SNAPSHOT = 1
STEP = 2
ADJUST = 4


def snapshot(stimulus, cycle=0, extra=0):
    stimulus.write(reg.TB_CTRL, SNAPSHOT | extra, cycle=cycle)
    for address in (reg.TB_SEC_LO, reg.TB_SEC_HI, reg.TB_NS, reg.TB_FRAC):
        stimulus.read(address)


def arguments(stimulus, seconds, nanoseconds, cycle):
    stimulus.write(reg.TB_SEC_LO, seconds & 0xFFFFFFFF, cycle=cycle)
    stimulus.write(reg.TB_SEC_HI, seconds >> 32)
    stimulus.write(reg.TB_NS, nanoseconds)


def step(stimulus, cycle, seconds, nanoseconds, extra=0):
    arguments(stimulus, seconds, nanoseconds, cycle - 40)
    stimulus.write(reg.TB_CTRL, STEP | extra, cycle=cycle)


def adjust(stimulus, cycle, offset):
    stimulus.write(reg.TB_ADJUST_NS, offset & 0xFFFFFFFF, cycle=cycle - 20)
    stimulus.write(reg.TB_CTRL, ADJUST, cycle=cycle)


def capture_reads(stimulus, cycle=0):
    stimulus.read(reg.TB_PPS_SEC_LO, cycle=cycle)
    for address in (reg.TB_PPS_SEC_HI, reg.TB_PPS_NS, reg.TB_PPS_FRAC, reg.TB_PPS_CTRL):
        stimulus.read(address)


def pps_control(stimulus, cycle, enable, width, clear=False):
    stimulus.write(reg.TB_PPS_CTRL, (width << 16) | (2 if clear else 0) | enable, cycle=cycle)
    stimulus.read(reg.TB_PPS_CTRL)


def events(stimulus):
    """Bus commands and 1PPS input levels, one slot each; gives the cycle of each slot."""
    slots = iter(range(FIRST_SLOT, 10**6, SLOT))

    # Seconds carry into the high word about 330 cycles after the step
    at = next(slots)
    step(stimulus, at, SECONDS, 999_999_000)
    snapshot(stimulus, at + 600)

    # 1PPS input edge, read back, then cleared
    at = next(slots)
    adjust(stimulus, at, -1000)
    stimulus.pps(1, cycle=at + 200)
    stimulus.pps(0, cycle=at + 260)
    capture_reads(stimulus, at + 300)
    pps_control(stimulus, at + 500, 1, 5, clear=True)

    # Step with a snapshot in the same write, which holds the time before it
    at = next(slots)
    step(stimulus, at, SECONDS + 0x11, 999_998_000, extra=SNAPSHOT)
    for address in (reg.TB_SEC_LO, reg.TB_SEC_HI, reg.TB_NS, reg.TB_FRAC):
        stimulus.read(address)

    # A wide pulse, cut short by a disable
    at = next(slots)
    pps_control(stimulus, at - 300, 1, PULSE_WIDE)
    step(stimulus, at, SECONDS + 0x12, 999_999_500)
    pps_control(stimulus, at + 700, 0, PULSE_WIDE)

    # One-cycle pulse after a rollover close to the step
    at = next(slots)
    pps_control(stimulus, at - 300, 1, 0)
    step(stimulus, at, SECONDS + 0x13, 999_999_990)
    stimulus.pps(1, cycle=at + 50)
    stimulus.pps(0, cycle=at + 90)
    capture_reads(stimulus, at + 150)

    # A step onto a whole second starts no second
    at = next(slots)
    step(stimulus, at, SECONDS + 0x14, 0)
    snapshot(stimulus, at + 300)

    # A positive adjust that carries starts a second
    at = next(slots)
    step(stimulus, at, SECONDS + 0x15, 999_999_000)
    adjust(stimulus, at + 150, 2000)
    snapshot(stimulus, at + 400)

    # A negative adjust that borrows starts none, and the count then rolls over again
    at = next(slots)
    step(stimulus, at, SECONDS + 0x16, 500)
    adjust(stimulus, at + 150, -2000)
    snapshot(stimulus, at + 300)

    # Increment changes, each with frames in flight
    at = next(slots)
    stimulus.write(reg.TB_INCR_FRAC, 0x2000_0000, cycle=at)
    snapshot(stimulus, at + 300)
    at = next(slots)
    stimulus.write(reg.TB_INCR_NS, 4, cycle=at)
    snapshot(stimulus, at + 300)
    at = next(slots)
    stimulus.write(reg.TB_INCR_NS, reg.GLOBAL_RESET[reg.TB_INCR_NS], cycle=at)
    stimulus.write(reg.TB_INCR_FRAC, reg.GLOBAL_RESET[reg.TB_INCR_FRAC])
    snapshot(stimulus, at + 300)

    # Ignored step and adjust
    at = next(slots)
    step(stimulus, at, SECONDS + 0x17, 1_000_000_000)
    snapshot(stimulus, at + 100)
    at = next(slots)
    adjust(stimulus, at, 1_000_000_000)
    snapshot(stimulus, at + 100)

    # Step and adjust in one write: the step wins
    at = next(slots)
    stimulus.write(reg.TB_ADJUST_NS, 12345, cycle=at - 60)
    step(stimulus, at, SECONDS + 0x18, 123_456_789, extra=ADJUST)
    snapshot(stimulus, at + 100)

    # 1PPS capture in the cycle that a clear of capture valid lands: the capture wins
    at = next(slots)
    stimulus.pps(1, cycle=at - 2)
    stimulus.write(reg.TB_PPS_CTRL, 2, cycle=at)
    capture_reads(stimulus)
    stimulus.pps(0, cycle=at + 100)
    return range(FIRST_SLOT, at + 1, SLOT)


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("timebase_events", 8, seed, speeds)
    # A level already high when reset ends is no edge
    stimulus.pps(1, cycle=0)
    stimulus.pps(0, cycle=60)
    per_port = {port: {"trailer": mode} for port, mode in TRAILERS.items()}
    per_port[0] = {"rx_comp": 0x0001_8000}
    per_port[4] = {"rx_comp": 0x0003_0001}
    per_port[2]["tx_comp"] = 0x0002_0000
    per_port[5]["tx_comp"] = 0x0001_C000
    configure(stimulus, ptp=1, mtu=9216, per_port=per_port)
    # PTP event messages are copied to the CPU, whose header carries the ingress stamp
    stimulus.write(reg.FORWARD_CTRL, reg.GLOBAL_RESET[reg.FORWARD_CTRL] | (1 << 6))
    stimulus.write(reg.DEVICE_ID, 0xA5)
    stimulus.vlan_write(VLAN_KEEP, (1 << 9) - 1, 0)
    for vid in (1, VLAN_KEEP):
        stimulus.mc_insert(vid, PTP_GROUP, EGRESS_MAP)
    stimulus.read(reg.TB_PPS_CTRL)
    stimulus.go()
    pps_control(stimulus, 0, 1, 5)

    # Around each event: a long 10G frame whose stored 25G copies leave after the
    # event, and a 25G PTP message whose 10G copies wait behind it. Between events a
    # short frame and a long PTP message.
    tag = 0
    for at in events(stimulus):
        for ingress, offset, kind in ((4, -150, "long"), (0, -2, "event"), (0, 300, "any"),
                                      (4, 450, "long-ptp")):
            vid = rng.choice((None, 1, VLAN_KEEP))
            message = tag % 4
            if kind == "any":
                kind = rng.choice(("udp", "ethernet", "plain"))
            elif kind == "event":
                kind = rng.choice(("udp", "ethernet"))
            if kind == "udp":
                data = packets.ptp_event_udp(source(ingress), tag, message,
                                             rng.choice((0, -0x2345)), vid=vid)
            elif kind == "ethernet":
                data = packets.ptp_event_ethernet(source(ingress), tag, message, 0x10000, vid=vid)
            elif kind == "plain":
                data = packets.multicast_frame(PTP_GROUP, source(ingress), 300, tag, vid=vid)
            elif kind == "long":
                data = packets.multicast_frame(PTP_GROUP, source(ingress), LONG, tag, vid=vid)
            elif tag % 2:
                data = packets.ptp_event_udp(source(ingress), tag, message, 0x7FFF0000, vid=vid,
                                             length=LONG)
            else:
                data = packets.ptp_event_ethernet(source(ingress), tag, message, 0, vid=vid,
                                                  length=LONG)
            stimulus.frame(ingress, at + offset, data, lane=rng.choice((0, 8)))
            tag += 1
    return stimulus
