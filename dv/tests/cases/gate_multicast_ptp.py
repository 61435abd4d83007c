"""Multicast and PTP Sync with trailers and correction on, short enough for a gate-level run."""

from common import (COUNTERS, SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source,
                    station)
from model import ethernet as eth
from model import packets
from model import registers as reg

MARKET_GROUP = 0xE1010101
PTP_GROUP = 0xE0000181
DEVICE_ID = 0x5A
# Both trailer modes among the 25G egresses of a 25G sender
TRAILERS = {0: 2, 1: 1, 2: 2, 3: 1}
KINDS = ("market-64", "market-300", "sync-udp", "sync-ethernet")
# Correction values, one of them near a carry out of the low 48 bits
CORRECTIONS = (0, 0x10000, -0x2345, 0x0000_FFFF_FFFF_8000)
BUSY_ROUNDS = 3


def message(kind, ingress, tag, rng, vid):
    if kind == "market-64":
        return packets.multicast_frame(MARKET_GROUP, source(ingress), 64, tag, vid=vid)
    if kind == "market-300":
        return packets.multicast_frame(MARKET_GROUP, source(ingress), 300, tag, vid=vid)
    correction = rng.choice(CORRECTIONS)
    if kind == "sync-udp":
        return packets.ptp_event_udp(source(ingress), tag, 0, correction, vid=vid)
    return packets.ptp_event_ethernet(source(ingress), tag, 0, correction, vid=vid)


def build(seed, ports=4):
    slow = ports - 1
    speeds = {slow: SPEED_10G}
    stimulus, rng = new_case("gate_multicast_ptp", ports, seed, speeds)
    per_port = {port: {"trailer": TRAILERS[port % 4], "ptp": 1} for port in range(ports)}
    configure(stimulus, per_port=per_port)
    stimulus.write(reg.DEVICE_ID, DEVICE_ID)

    # Both groups reach every line port but the sender; the Sync over Ethernet floods
    everyone = (1 << ports) - 1
    stimulus.mc_insert(1, MARKET_GROUP, everyone)
    stimulus.mc_insert(1, PTP_GROUP, everyone)
    stimulus.uc_insert(1, packets.mac_bytes(station(2)), 2)
    stimulus.go()

    # Every egress idle: a 25G and a 10G ingress, each kind, tag and lane
    tag = 0
    cycle = 20
    for ingress in (0, slow):
        for kind in KINDS:
            for vid in (None, 1):
                for lane in (0, 8):
                    data = message(kind, ingress, tag, rng, vid)
                    stimulus.frame(ingress, cycle, data, lane=lane)
                    tag += 1
                    # Room for the 10G copies of a 25G frame to leave first
                    cycle += 2 * frame_cycles(len(data) + 30, SPEED_10G) + 80

    # Port 2 busy with a long unicast frame while a group frame and a Sync arrive,
    # so its copies are read from the buffer after the others have left
    for _ in range(BUSY_ROUNDS):
        data = packets.test_frame(station(2), source(1), 1518, tag)
        stimulus.frame(1, cycle, data)
        tag += 1
        start = cycle + 60
        for kind in ("market-300", "sync-udp"):
            data = message(kind, 0, tag, rng, rng.choice((None, 1)))
            stimulus.frame(0, start, data, lane=rng.choice((0, 8)))
            tag += 1
            start += frame_cycles(len(data), SPEED_25G) + 20
        cycle += 2 * frame_cycles(1518, SPEED_25G) + 600

    stimulus.read_counters(range(ports), COUNTERS, cycle=cycle + 2000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Sync copies left corrected with a trailer, group frames reached three egresses, and
    fast-path copies of one frame at one speed left in the same cycle."""
    syncs = corrected = 0
    egresses = {}
    departures = {}
    for copy, frame in matcher.matched:
        egresses.setdefault(copy.frame_id, set()).add(copy.egress)
        if copy.fixed_cycle is not None:
            departures.setdefault((copy.frame_id, copy.egress_speed), set()).add(frame.cycle)
        if not eth.Parsed(frame.data).ptp_event:
            continue
        syncs += 1
        ok = bool(copy.ptp and copy.ptp_ok and copy.trailer)
        corrected += ok
        tally.check("sync-corrected", ok, f"frame {copy.frame_id} on port {copy.egress} left "
                    f"without correction or trailer in the model")
    tally.check("sync-corrected", syncs > 0, "no Sync copy left")
    wide = sum(1 for ports in egresses.values() if len(ports) >= 3)
    tally.check("multicast-wide", wide > 0, "no frame left on three or more egresses")
    for (frame_id, _), cycles in departures.items():
        tally.check("multicast-together", len(cycles) == 1,
                    f"fast-path copies of frame {frame_id} left in cycles {sorted(cycles)}")
    shared = sum(1 for copy, _ in matcher.matched if copy.fixed_cycle is not None) - len(departures)
    tally.check("multicast-together", shared > 0, "no two fast-path copies of one frame at one "
                "speed")
    print(f"Sync copies: {syncs}, {corrected} with correction and trailer; frames on three or "
          f"more egresses: {wide}; fast-path copies beside another of their frame and speed: "
          f"{shared}")
