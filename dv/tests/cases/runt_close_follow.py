"""Runts of 1 to 20 bytes, each followed closely on its port by a good frame to another egress.

Port 0 runs at 25G and port 2 at 10G, each in cut-through and then in store-and-forward mode.
A runt starts with the address of the station behind one egress, as far as its length allows,
has or lacks an FCS that matches its bytes, and starts in lane 0 or 8. Its follower, 64 to 128
bytes to the station behind another egress, starts in the first lane 0 or 8 after the runt's /T/, after the
shortest gap of the deficit rule, a few cycles later, or, for runts of 8 and 16 bytes, with its
/S/ in place of the runt's /T/. Each follower must leave once, whole and good, on its own
egress and nowhere else, and each runt must be counted as CNT_DROP_RUNT, or CNT_DROP_CODE when
the follower's /S/ ends it, and never leave with a good FCS.
"""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, new_case, source, station
from common import unicast_entries
from model import ethernet as eth
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import CLOSE_FOLLOW, START_INSIDE

INGRESSES = {0: SPEED_25G, 2: SPEED_10G}
SPEEDS = {0: SPEED_25G, 1: SPEED_25G, 2: SPEED_10G, 3: SPEED_10G}
RUNT_LENGTHS = range(1, 21)
# A matching FCS needs a byte before it, as a runt of four bytes would be the same every time
FCS_BYTES = 4
# A /S/ can end a runt only where its data ends just before lane 0 or 8
START_ENDED = (8, 16)
LANES = (0, 8)
FOLLOWS = ("close", "rule", "later")
FOLLOWER_LENGTHS = (64, 129)
LATER_CYCLES = (1, 9)
# Cycles from one trial to the next at each ingress speed, before a random spread
PERIOD = {SPEED_25G: 48, SPEED_10G: 96}
SPREAD = tb.PATTERN_PERIOD
# Cycles after the last trial of a block before the mode of the next block is committed
SETTLE = 1500
MODES = (1, 0)


def runt_bytes(rng, egress, length, good_fcs, used):
    """A runt of length bytes that starts with the address of the station behind egress and
    goes on with random bytes, its last four bytes the CRC of the others when good_fcs is set
    and anything else otherwise.

    Every runt of an ingress differs from the others, because the checker pairs a stomped
    capture with the first copy whose bytes it matches, and a runt's copy may be dropped. A
    runt too short to differ by its random bytes takes random bytes from its first one on,
    with that byte even so that it still looks like a unicast address.
    """
    head = packets.mac_bytes(station(egress))
    for attempt in range(1000):
        if attempt:
            head = bytes([rng.randrange(0, 256, 2)]) + rng.randbytes(5)
        body = (head + rng.randbytes(16))[:length]
        raw = bytearray(eth.with_fcs(body[:length - 4]) if good_fcs else body)
        if not good_fcs and len(raw) >= 4 and eth.fcs_ok(bytes(raw)):
            raw[-1] ^= 0x01
        if bytes(raw) not in used:
            used.add(bytes(raw))
            return bytes(raw)
    raise ValueError(f"no unused runt of {length} bytes left")


def trials_of(rng):
    trials = []
    for length in RUNT_LENGTHS:
        for good_fcs in (False, True) if length > FCS_BYTES else (False,):
            for lane in LANES:
                for follow in FOLLOWS:
                    trials.append((length, good_fcs, lane, follow))
                if length in START_ENDED:
                    trials.append((length, good_fcs, lane, "start"))
    rng.shuffle(trials)
    return trials


def build(seed, ports=4):
    stimulus, rng = new_case("runt_close_follow", ports, seed, speeds=SPEEDS)
    for port, speed in SPEEDS.items():
        stimulus.set_speed(port, speed, rx_phase=rng.randrange(tb.PATTERN_PERIOD))
    stimulus.notes["verdict_before_decision"] = True
    # Runs on past a bound checker's report, so that every trial is seen
    stimulus.notes["error_limit"] = 1000
    configure(stimulus)
    unicast_entries(stimulus, range(ports))

    blocks = [(ingress, mode) for mode in MODES for ingress in INGRESSES]
    pairs = []
    used = {}
    tag = 0
    for block, (ingress, mode) in enumerate(blocks):
        stimulus.go()
        if block and blocks[block - 1][1] != mode:
            for port in INGRESSES:
                stimulus.port_config(port, speed=SPEEDS[port], cut=mode)
            stimulus.commit()
            stimulus.go()
        speed = INGRESSES[ingress]
        others = [port for port in range(ports) if port != ingress]
        cycle = 100
        for length, good_fcs, lane, follow in trials_of(rng):
            runt_egress, follow_egress = rng.sample(others, 2)
            start = cycle + rng.randrange(SPREAD)
            data = runt_bytes(rng, runt_egress, length, good_fcs, used.setdefault(ingress, set()))
            code_error = {"close": CLOSE_FOLLOW, "start": START_INSIDE}.get(follow, -1)
            runt = stimulus.frame(ingress, start, data, lane=lane, fcs=False,
                                  code_error=code_error)
            tag += 1
            size = rng.randrange(*FOLLOWER_LENGTHS)
            data = packets.test_frame(station(follow_egress), source(ingress), size, tag)
            if follow == "later":
                follower = stimulus.frame(ingress, start + rng.randrange(*LATER_CYCLES), data,
                                          lane=rng.choice((-1, 0, 8)))
            else:
                follower = stimulus.frame(ingress, start, data, lane=-1)
            tag += 1
            pairs.append((runt, follower, ingress, mode, length, good_fcs, lane, follow,
                          runt_egress, follow_egress))
            cycle += PERIOD[speed]
        # Lets the last copies leave before the next block's COMMIT
        stimulus.read(reg.VERSION, cycle=cycle + SETTLE, check=False)
    stimulus.notes["pairs"] = pairs
    stimulus.go()
    stimulus.read_counters(range(ports), COUNTERS + ("drop_admission",), cycle=SETTLE)
    stimulus.drain = 2000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each follower left its own egress once, good, and no other, each runt was counted by its
    reason, and no capture with a good FCS carried a runt's bytes."""
    departures = {}
    for frame in log.tx:
        departures.setdefault(bytes(frame.data[:-4]), []).append(frame)
    followers = set()
    wanted = {}
    shortest = {}
    for (runt, follower, ingress, mode, length, good_fcs, lane, follow, runt_egress,
         follow_egress) in scenario["notes"]["pairs"]:
        body = bytes.fromhex(expected.frames[follower]["data"])[:-4]
        seen = [(frame.port, frame.cycle, frame.error) for frame in departures.get(body, [])]
        _, sof, _ = log.rx.get(runt, (None, None, None))
        end = log.rx_end.get(runt)
        _, follower_sof, follower_lane = log.rx.get(follower, (None, None, None))
        fcs = "matching" if good_fcs else "other"
        mode_name = "cut-through" if mode else "store-and-forward"
        tally.check("own-result", len(seen) == 1 and seen[0][0] == follow_egress
                    and not seen[0][2],
                    f"port {ingress} {mode_name}: runt {runt} of {length} bytes ({fcs} FCS, lane "
                    f"{lane}, /S/ {sof}, end {end}) toward port {runt_egress}, then {follow} "
                    f"follower {follower} to port {follow_egress} (/S/ {follower_sof} lane "
                    f"{follower_lane}): it left as (port, cycle, stomped) {seen}")
        if follow == "close" and sof is not None and follower_sof is not None:
            pcs = scenario["pcs"][str(ingress)]
            words = sum(tb.pattern_valid(cycle, pcs["speed"], pcs["rx_phase"])
                        for cycle in range(sof + 1, follower_sof + 1))
            gap = 16 * words + follower_lane - (lane + 8 + length)
            shortest[gap] = shortest.get(gap, 0) + 1
        reason = "drop_code" if follow == "start" else "drop_runt"
        wanted[(ingress, reason)] = wanted.get((ingress, reason), 0) + 1
        followers.add(body)
    for frame in log.tx:
        if not frame.error:
            tally.check("runt-good", bytes(frame.data[:-4]) in followers,
                        f"frame of {len(frame.data)} bytes on port {frame.port} at cycle "
                        f"{frame.cycle} leaves good and is no follower")
    counters = {}
    reads = [read for read in log.reads if reg.CNT_BASE <= read[2] < reg.CNT_BASE + 0x4000]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        counters[(port, reg.COUNTERS[offset // 8])] = low[3] | (high[3] << 32)
    for ingress in INGRESSES:
        for reason in ("drop_runt", "drop_code", "drop_fcs"):
            value = counters.get((ingress, reason))
            tally.check("runt-count", value == wanted.get((ingress, reason), 0),
                        f"port {ingress} {reason} reads {value}, the case sent "
                        f"{wanted.get((ingress, reason), 0)}")
    print("gaps after runts ended by /T/ with the follower in the next start lane: "
          + ", ".join(f"{gap} bytes x{count}" for gap, count in sorted(shortest.items())))
    tally.check("exercised", shortest and min(shortest) <= 4, "no follower came closer than "
                f"the deficit rule allows: {sorted(shortest)}")
