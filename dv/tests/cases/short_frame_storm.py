"""Good frames in bursts among storms of frames that last one or two receive words.

Every port of the 8-port build runs at 25G or 10G and cuts through or stores, drawn per seed
with both of each present, and learns the station behind it from two broadcasts before the
traffic starts. Each ingress then sends bursts at the shortest gaps that the receive MAC takes:
good frames of 64 to 300 bytes (unicast to learned stations, groups, broadcasts and PTP event
messages over UDP, some tagged) with storms before and between them. A storm frame is a runt
closed by /T/, a frame cut by the /S/ of the next one in lane 0 or 8, or a frame ended by
another control character, and now and then a frame of 64 to 100 bytes with a bad FCS. Bursts
are spaced so that most egresses are idle at a good frame's decision.

Every frame counts once in CNT_RX_FRAMES and in the counter of its one reason, every good frame
leaves whole on each egress of its map, no bad frame leaves with a good FCS, and a good frame
that the model finds to an idle egress leaves at its launch cycle.
"""

from common import SPEED_10G, SPEED_25G, configure, counter_values, new_case, station
from model import ethernet as eth
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import CLOSE_FOLLOW, START_INSIDE, control_end

PORTS = 8
TAGGED_VID = 10
GROUPS = (0xE1050001, 0xE1050002, 0xE1050003, 0xE1050004)
PTP_GROUP = 0xE0000181
# Unicast misses and unknown groups go nowhere, so a storm frame too short to hold its
# destination address has no copy whatever its missing bytes are taken to be
FORWARD = 0x20
# Control characters other than /S/, /T/ and /E/: idle, sequence, signal and reserved codes
CONTROL_CHARACTERS = (0x07, 0x9C, 0x5C, 0x1C, 0xF7)

LEARN_START = 100
LEARN_SPACING = 40
TRAFFIC_START = 1800
TRAFFIC_END = 120_000
COUNTER_WAIT = 3000
# Mean idle cycles between the bursts of one ingress, by its speed
BURST_IDLE = {SPEED_25G: 650, SPEED_10G: 900}
GOOD_FRAMES = (1, 5)
GOOD_SIZES = (64, 301)
BAD_FCS_SIZES = (64, 101)
STORM_CHANCE = 0.85
BAD_FCS_CHANCE = 0.08
# Bytes a storm frame needs to carry a learned station's address and a three-byte serial ahead
# of the four that count as its FCS. The checker pairs a stomped capture of a code error with a
# copy whose bytes differ in one place at most, so any two serials differ in two of their bytes.
ADDRESSED_BYTES = 13


class Plan:
    """Ports, tables and frames of one seed."""

    def __init__(self, stimulus, rng):
        self.stimulus = stimulus
        self.rng = rng
        ports = list(range(PORTS))
        while True:
            self.speed = {port: SPEED_25G if rng.random() < 0.65 else SPEED_10G for port in ports}
            self.cut = {port: int(rng.random() < 0.7) for port in ports}
            fast_cut = [port for port in ports if self.speed[port] == SPEED_25G and self.cut[port]]
            if (SPEED_10G in self.speed.values() and len(fast_cut) >= 2
                    and 0 in self.cut.values()):
                break
        self.ptp = {port: rng.randrange(2) for port in ports}
        self.untag = rng.randrange(1 << PORTS)
        self.groups = {}
        for vid in (1, TAGGED_VID):
            for group in GROUPS + (PTP_GROUP,):
                members = rng.sample(ports, rng.randrange(2, 5))
                self.groups[(vid, group)] = sum(1 << port for port in members)
        self.tag = 0
        self.serial = 0
        self.kinds = {}

    def note(self, ident, kind, **fields):
        self.kinds[str(ident)] = dict(fields, kind=kind)

    def good_frame(self, ingress):
        """Bytes of a good frame without its FCS, and its kind."""
        rng = self.rng
        vid = TAGGED_VID if rng.random() < 0.3 else None
        size = rng.randrange(*GOOD_SIZES) if rng.random() < 0.5 else rng.randrange(64, 101)
        sa = station(ingress)
        pick = rng.random()
        self.tag += 1
        if pick < 0.5:
            egress = rng.choice([port for port in range(PORTS) if port != ingress])
            return packets.test_frame(station(egress), sa, size, self.tag, vid=vid), "unicast"
        if pick < 0.72:
            group = rng.choice(GROUPS)
            return packets.multicast_frame(group, sa, size, self.tag, vid=vid), "multicast"
        if pick < 0.92:
            checksum = 0 if rng.random() < 0.3 else None
            data = packets.ptp_event_udp(sa, self.tag, rng.randrange(4),
                                         correction=rng.randrange(1 << 40), vid=vid,
                                         length=max(size, 90), checksum=checksum)
            return data, "ptp"
        return packets.test_frame("ff:ff:ff:ff:ff:ff", sa, size, self.tag, vid=vid), "broadcast"

    def storm_bytes(self, ingress, length):
        """A storm frame's bytes: a learned station's address and a serial when it is long
        enough, random bytes behind an address that no table holds otherwise."""
        rng = self.rng
        if length >= ADDRESSED_BYTES and rng.random() < 0.85:
            egress = rng.choice([port for port in range(PORTS) if port != ingress])
            low, high = self.serial & 0xFF, (self.serial >> 8) & 0xFF
            self.serial += 1
            head = packets.mac_bytes(station(egress)) + bytes([low, high, (low + high) & 0xFF])
            return head + rng.randbytes(length - len(head)), egress
        first = rng.choice([value for value in range(0x0A, 0xFF, 2)
                            if value not in (0x02, 0x06)])
        return bytes([first]) + rng.randbytes(length - 1), None


class Burst:
    """Frames of one ingress chained at the shortest gaps, with the lane of each /S/."""

    def __init__(self, plan, ingress, cycle):
        self.plan = plan
        self.ingress = ingress
        self.cycle = cycle
        self.lane = plan.rng.choice((0, 8))
        self.inside = False
        self.frames = []
        self.length = 0

    def add(self, data, code_error, kind, **fields):
        self.frames.append((data, code_error, kind, fields, self.lane, self.inside))
        end = self.lane + 8 + len(data)
        self.inside = code_error == START_INSIDE
        self.lane = (end if self.inside else (end // 8 + 1) * 8) % 16
        self.length += 8 + len(data) + 8

    def good(self):
        data, kind = self.plan.good_frame(self.ingress)
        self.add(eth.with_fcs(data), CLOSE_FOLLOW, kind)

    def bad_fcs(self):
        data, kind = self.plan.good_frame(self.ingress)
        size = self.plan.rng.randrange(*BAD_FCS_SIZES)
        raw = bytearray(eth.with_fcs(data[:size - 4]))
        raw[-1] ^= 1 << self.plan.rng.randrange(8)
        self.add(bytes(raw), CLOSE_FOLLOW, "bad_fcs")

    def short(self, kind):
        """A frame of one or two receive words. A /S/ in lane 0 inside a frame starts a frame
        only when lanes 8 to 15 of its word hold no control character, so such a frame gets
        eight bytes or more."""
        rng = self.plan.rng
        least = 8 if self.inside and self.lane == 0 else 1
        if kind == "cut":
            choices = (8, 16) if self.lane == 0 else (8,)
            length = rng.choice(choices)
        elif self.lane == 0 and least == 1 and rng.random() < 0.6:
            length = rng.randrange(1, 8)
        else:
            length = rng.randrange(least, 24 if self.lane == 0 else 16)
        data, egress = self.plan.storm_bytes(self.ingress, length)
        if kind == "runt" and length > 4 and rng.random() < 0.4:
            data = eth.with_fcs(data[:-4])
        words = 1 if self.lane + 8 + length + (kind != "cut") <= 16 else 2
        if kind == "cut":
            code_error = START_INSIDE
        elif kind == "control":
            code_error = control_end(rng.choice(CONTROL_CHARACTERS))
        else:
            code_error = CLOSE_FOLLOW
        self.add(data, code_error, kind, words=words, egress=egress)

    def storm(self):
        rng = self.plan.rng
        pick = rng.random()
        count = (rng.randrange(1, 4) if pick < 0.4 else rng.randrange(4, 9) if pick < 0.7
                 else rng.randrange(9, 17))
        same = rng.choice(("runt", "cut", "control")) if rng.random() < 0.5 else None
        for _ in range(count):
            if same is None and rng.random() < BAD_FCS_CHANCE:
                self.bad_fcs()
                continue
            self.short(same or rng.choice(("runt", "cut", "control")))

    def close(self):
        """The last frame ends with /T/ and leaves the next burst to the gap rule."""
        if self.frames[-1][1] != CLOSE_FOLLOW:
            self.short("runt")
        data, _, kind, fields, lane, inside = self.frames[-1]
        self.frames[-1] = (data, -1, kind, fields, lane, inside)

    def emit(self):
        stimulus = self.plan.stimulus
        for index, (data, code_error, kind, fields, lane, inside) in enumerate(self.frames):
            ident = stimulus.frame(self.ingress, self.cycle, data, lane=lane if index == 0 else -1,
                                   fcs=False, code_error=code_error)
            self.plan.note(ident, kind, lane=lane, inside=inside, **fields)
        speed = self.plan.speed[self.ingress]
        return int(self.length / tb.bytes_per_cycle(speed)) + 4


def traffic(plan, ingress):
    rng = plan.rng
    cycle = TRAFFIC_START + rng.randrange(300)
    while cycle < TRAFFIC_END:
        burst = Burst(plan, ingress, cycle)
        for _ in range(rng.randrange(*GOOD_FRAMES)):
            if rng.random() < STORM_CHANCE:
                burst.storm()
            burst.good()
        if rng.random() < 0.5:
            burst.storm()
        burst.close()
        cycle += burst.emit()
        cycle += int(rng.expovariate(1 / BURST_IDLE[plan.speed[ingress]]))


def build(seed, ports=PORTS):
    stimulus, rng = new_case("short_frame_storm", ports, seed)
    plan = Plan(stimulus, rng)
    for port in range(ports):
        stimulus.set_speed(port, plan.speed[port], rx_phase=rng.randrange(tb.PATTERN_PERIOD),
                           tx_phase=0)
    stimulus.notes.update({"verdict_before_decision": True, "idle_from_wire": True,
                           "late_after_inside": True, "error_limit": 1000})
    per_port = {port: {"speed": plan.speed[port], "cut": plan.cut[port], "ptp": plan.ptp[port],
                       "learn": 1} for port in range(ports)}
    configure(stimulus, per_port=per_port)
    stimulus.write(reg.FORWARD_CTRL, FORWARD)
    everyone = (1 << (ports + 1)) - 1
    stimulus.vlan_write(TAGGED_VID, everyone, plan.untag)
    for (vid, group), port_map in sorted(plan.groups.items()):
        stimulus.mc_insert(vid, group, port_map)
    stimulus.go()

    # Stations learned from their own broadcasts in both VLANs
    for port in range(ports):
        for index, vid in enumerate((None, TAGGED_VID)):
            cycle = LEARN_START + (2 * port + index) * LEARN_SPACING
            plan.tag += 1
            data = packets.test_frame("ff:ff:ff:ff:ff:ff", station(port), 64, plan.tag, vid=vid)
            ident = stimulus.frame(port, cycle, data, lane=0)
            plan.note(ident, "learn")

    for ingress in range(ports):
        traffic(plan, ingress)
    stimulus.read_counters(range(ports + 1), reg.COUNTERS, cycle=TRAFFIC_END + COUNTER_WAIT)
    stimulus.notes["kinds"] = plan.kinds
    stimulus.notes["max_cycles"] = TRAFFIC_END + COUNTER_WAIT + 20_000
    return stimulus


# Checks

REASONS = {"fcs": "drop_fcs", "runt": "drop_runt", "code": "drop_code",
           "oversize": "drop_oversize"}


def frame_order(scenario):
    """Frames of each ingress in the order they were sent."""
    order = {}
    for frame in scenario["frames"]:
        order.setdefault(frame["port"], []).append(frame["id"])
    return order


def check_counts(tally, expected, log, scenario, counters):
    """Each frame once in CNT_RX_FRAMES and once in the counter of its reason."""
    for port in range(scenario["num_ports"]):
        received = [ident for ident, (rx_port, _, _) in log.rx.items() if rx_port == port]
        value = counters.get((port, "rx_frames"))
        tally.check("storm-count", value == len(received),
                    f"port {port} rx_frames reads {value}, {len(received)} frames received")
        for error, name in REASONS.items():
            wanted = sum(1 for ident in received
                         if expected.results.get(ident, {}).get("error") == error)
            value = counters.get((port, name))
            tally.check("storm-count", value == wanted,
                        f"port {port} {name} reads {value}, {wanted} such frames received")
        value = counters.get((port, "drop_vlan"))
        tally.check("storm-count", value == 0, f"port {port} drop_vlan reads {value}")


def check_delivery(tally, expected, log, scenario, matcher, counters):
    """Every good frame leaves whole once on each egress of its map, unless its admission may
    have failed and CNT_DROP_ADMISSION counts it."""
    kinds = scenario["notes"]["kinds"]
    whole = {}
    for copy, frame in matcher.matched:
        if not frame.error:
            whole.setdefault((copy.frame_id, copy.egress), []).append(frame.cycle)
    order = frame_order(scenario)
    missing_frames = {}
    good = 0
    for port, idents in order.items():
        run = 0
        for ident in idents:
            kind = kinds.get(str(ident), {}).get("kind")
            result = expected.results.get(ident)
            if kind in ("runt", "cut", "control"):
                run += 1
                continue
            if result is None or result.get("error") is not None:
                run = 0
                continue
            good += 1
            lost = []
            for copy in result["copies"]:
                seen = whole.get((ident, copy.egress), [])
                if len(seen) != 1:
                    lost.append((copy.egress, len(seen)))
            if lost and result.get("crowded"):
                missing_frames[port] = missing_frames.get(port, 0) + 1
                continue
            _, sof, lane = log.rx.get(ident, (port, None, None))
            tally.check("good-delivery", not lost,
                        f"good {kind} frame {ident} of port {port} (/S/ {sof} lane {lane}, after "
                        f"{run} storm frames): (egress, whole copies seen) {lost}")
            run = 0
    for port in range(scenario["num_ports"]):
        value = counters.get((port, "drop_admission"), 0)
        crowded = sum(1 for ident in order.get(port, ())
                      if expected.results.get(ident, {}).get("crowded"))
        tally.check("good-delivery", missing_frames.get(port, 0) <= value <= crowded,
                    f"port {port} drop_admission reads {value}, with "
                    f"{missing_frames.get(port, 0)} good frames short of copies and {crowded} "
                    "frames whose admission the model cannot tell")
    print(f"good frames: {good}")


def check_unstomped(tally, expected, log, matcher):
    """Every capture with a good FCS is a copy of a good frame."""
    paired = {id(frame): copy for copy, frame in matcher.matched}
    for frame in log.tx:
        if frame.error or frame.broken:
            continue
        copy = paired.get(id(frame))
        error = None if copy is None else expected.results.get(copy.frame_id, {}).get("error")
        tally.check("no-bad-unstomped", copy is not None and error is None,
                    f"port {frame.port} sent {len(frame.data)} bytes at {frame.cycle} with a good "
                    f"FCS, " + ("a copy of no frame" if copy is None else
                                f"a copy of frame {copy.frame_id}, received with {error}"))


def check_fast(tally, expected, log, scenario, matcher):
    """Figures of the fast path behind storms; the departures themselves are checked with
    every other copy on a fixed cycle."""
    kinds = scenario["notes"]["kinds"]
    on_time = fixed = behind_run = behind_run_on_time = 0
    for copy, frame in matcher.matched:
        if copy.fixed_cycle is None or copy.stomp:
            continue
        fixed += 1
        on_time += frame.cycle == copy.fixed_cycle
        order = frame_order(scenario)[copy.ingress]
        position = order.index(copy.frame_id)
        before = [kinds.get(str(ident), {}) for ident in order[max(position - 6, 0):position]]
        if len(before) == 6 and all(item.get("kind") in ("runt", "cut", "control")
                                    and item.get("words") == 1 for item in before):
            behind_run += 1
            behind_run_on_time += frame.cycle == copy.fixed_cycle
    print(f"good copies the model finds idle at D: {fixed}, {on_time} at their launch cycle; "
          f"behind six or more one-word frames: {behind_run}, {behind_run_on_time} on time")
    tally.check("exercised", fixed >= 200, f"only {fixed} good copies to an idle egress")


def check_exercised(tally, scenario, log):
    kinds = scenario["notes"]["kinds"]
    order = frame_order(scenario)
    runs = 0
    for port, idents in order.items():
        if scenario["pcs"][str(port)]["speed"] != SPEED_25G:
            continue
        length = 0
        for ident in idents:
            item = kinds.get(str(ident), {})
            if item.get("kind") in ("runt", "cut", "control") and item.get("words") == 1:
                length += 1
                continue
            runs += length >= 6
            length = 0
    counts = {}
    for item in kinds.values():
        counts[item["kind"]] = counts.get(item["kind"], 0) + 1
    print(f"frames by kind: {dict(sorted(counts.items()))}; runs of six or more one-word "
          f"frames at 25G: {runs}")
    tally.check("exercised", runs >= 20, f"only {runs} runs of six or more one-word frames at 25G")
    for kind in ("runt", "cut", "control", "bad_fcs", "unicast", "multicast", "ptp",
                 "broadcast"):
        tally.check("exercised", counts.get(kind, 0) >= 10, f"only {counts.get(kind, 0)} {kind}")
    tally.check("exercised", len(log.rx) == len(scenario["frames"]),
                f"{len(log.rx)} of {len(scenario['frames'])} frames sent")


def check(tally, expected, log, matcher, scenario):
    counters = counter_values(log)
    check_counts(tally, expected, log, scenario, counters)
    check_delivery(tally, expected, log, scenario, matcher, counters)
    check_unstomped(tally, expected, log, matcher)
    check_fast(tally, expected, log, scenario, matcher)
    check_exercised(tally, scenario, log)
