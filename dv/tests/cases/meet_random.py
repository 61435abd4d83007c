"""Random traffic while the register bus rewrites the tables, settings and time base it uses."""

from common import SPEED_10G, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb

SPEEDS = {6: SPEED_10G, 7: SPEED_10G}
ETHERNET = range(8)
CPU = 8
VLANS = (1, 10)
ALL_PORTS = 0xFF
# Event messages over Ethernet flood as multicast misses, so they go tagged into a VLAN of the
# 25G ports alone
PTP_VLAN = 20
FAST_PORTS = 0x3F
# Roaming stations that the bus moves and deletes while frames to them arrive
ROAMING = (packets.mac(0x7701), packets.mac(0x7702))
GROUP_A = 0xE1010101
GROUP_B = 0xE1020202
PTP_GROUP = 0xE0000181
TRAP_GROUP = 0xE1030303
GROUPS = (GROUP_A, GROUP_B, PTP_GROUP)
# Floods to all members, IGMP trap, PTP event messages copied to the CPU
FORWARD = 0x65
MTUS = (1200, 1518, 1518, 2000, 2000, 9216)
TRAFFIC_START = 100
TRAFFIC_END = 45000
SLOT = 520
FIRST_SLOT = 400
# Mean idle cycles between background frames of one ingress
BACKGROUND_IDLE = {tb.SPEED_25G: 1000, tb.SPEED_10G: 1300}
DRAIN = 5000
SNAPSHOT = 1
STEP = 2
ADJUST = 4
PPS_HIGH = 30
PPS_WIDTH = 6
# Counters read while frames still flow, and the cycles of slack the case gives a counter to
# take an event seen at the pins
LIVE_COUNTERS = ("rx_frames", "rx_bytes", "tx_frames", "tx_bytes", "drop_oversize")
COUNT_SLACK = 64
SIZE_BINS = ((64, 64), (65, 127), (128, 255), (256, 511), (512, 1023), (1024, 1518),
             (1519, 10**6))


class Traffic:
    """Frames of the case, with the tag that numbers their payloads."""

    def __init__(self, stimulus, rng):
        self.stimulus = stimulus
        self.rng = rng
        self.tag = 0

    def size(self):
        pick = self.rng.random()
        if pick < 0.55:
            return self.rng.randrange(64, 128)
        if pick < 0.85:
            return self.rng.randrange(128, 700)
        return self.rng.randrange(700, 1700)

    def vid(self):
        return self.rng.choice((None, None, 1, 10))

    def unicast(self, ingress, cycle, da, size=None):
        data = packets.test_frame(da, source(ingress, self.rng.randrange(4)), size or self.size(),
                                  self.tag, vid=self.vid())
        return self.send(ingress, cycle, data)

    def group(self, ingress, cycle, group, size=None):
        size = size or min(self.size(), 1500)
        data = packets.multicast_frame(group, source(ingress), size, self.tag, vid=self.vid())
        return self.send(ingress, cycle, data)

    def ptp(self, ingress, cycle):
        kind = self.rng.randrange(4)
        correction = self.rng.getrandbits(44) - (1 << 43)
        length = self.rng.choice((None, 90, 128))
        if ingress < 6 and self.rng.random() < 0.5:
            data = packets.ptp_event_ethernet(source(ingress), self.tag, kind, correction,
                                              vid=PTP_VLAN, length=length)
        else:
            data = packets.ptp_event_udp(source(ingress), self.tag, kind, correction,
                                         vid=self.vid(), length=length,
                                         checksum=self.rng.choice((None, None, 0)))
        return self.send(ingress, cycle, data)

    def igmp(self, ingress, cycle):
        return self.send(ingress, cycle, packets.igmp_report(source(ingress), TRAP_GROUP,
                                                             self.tag))

    def send(self, ingress, cycle, data):
        self.stimulus.frame(ingress, cycle, data, lane=self.rng.choice((0, 8)))
        self.tag += 1
        speed = self.stimulus.pcs[ingress]["speed"]
        return cycle + frame_cycles(len(data) + 4, speed)

    def background(self, ingress, start, end):
        speed = self.stimulus.pcs[ingress]["speed"]
        cycle = start + self.rng.randrange(200)
        while cycle < end:
            pick = self.rng.random()
            others = [port for port in ETHERNET if port != ingress]
            if pick < 0.32:
                # Stations behind the 10G ports get less, so their egresses keep up
                egress = self.rng.choice(others + 2 * [port for port in others if port < 6])
                cycle = self.unicast(ingress, cycle, station(egress))
            elif pick < 0.52:
                cycle = self.unicast(ingress, cycle, self.rng.choice(ROAMING))
            elif pick < 0.68:
                cycle = self.group(ingress, cycle, self.rng.choice((GROUP_A, GROUP_B)))
            elif pick < 0.90:
                cycle = self.ptp(ingress, cycle)
            elif pick < 0.94:
                cycle = self.igmp(ingress, cycle)
            else:
                cycle = self.unicast(ingress, cycle, station(self.rng.choice(others)),
                                     size=self.rng.choice((1400, 1518, 1522, 1600, 2000)))
            cycle += int(self.rng.expovariate(1 / BACKGROUND_IDLE[speed])) + 1

    def burst(self, cycle, send, senders=3, before=60, after=120, spacing=(18, 36),
              ingresses=None):
        """Short frames from a few ingresses across a bus event at the given cycle."""
        for ingress in ingresses or self.rng.sample(list(ETHERNET), senders):
            at = cycle - before + self.rng.randrange(spacing[1])
            while at < cycle + after:
                end = send(ingress, at)
                at = max(end, at + self.rng.randrange(*spacing))


def table_args(stimulus, vid, key, cycle, port=None, port_map=None):
    stimulus.write(reg.TBL_VID, vid, cycle=cycle)
    stimulus.write(reg.TBL_KEY_LO, key & 0xFFFFFFFF)
    stimulus.write(reg.TBL_KEY_HI, key >> 32)
    if port is not None:
        stimulus.write(reg.TBL_PORT, port)
    if port_map is not None:
        stimulus.write(reg.TBL_MAP_LO, port_map & 0xFFFFFFFF)
        stimulus.write(reg.TBL_MAP_HI, port_map >> 32)


def random_map(rng):
    """Two to four 25G ports, and now and then a 10G one."""
    ports = rng.sample(range(6), rng.randrange(2, 5))
    if rng.random() < 0.25:
        ports.append(rng.choice((6, 7)))
    return sum(1 << port for port in ports)


def port_settings(rng, port, speed):
    """Random shadow values of one port; learning stays off."""
    return {
        reg.PORT_CFG: speed | (rng.choice((1, 1, 0)) << 1) | (rng.choice((0, 1, 2)) << 2)
        | (rng.randrange(2) << 4),
        reg.PORT_MTU: rng.choice(MTUS),
        reg.PORT_RX_COMP: rng.choice((0, rng.getrandbits(20), rng.getrandbits(32))),
        reg.PORT_TX_COMP: rng.choice((0, rng.getrandbits(20), rng.getrandbits(32))),
        reg.PORT_VID: rng.choice(VLANS),
    }


def write_port(stimulus, port, values, cycle=0):
    for offset, value in values.items():
        stimulus.write(reg.port_reg(port, offset), value, cycle=cycle)
        cycle = 0


def set_up(stimulus, rng):
    stimulus.wait_init()
    for port in ETHERNET:
        speed = stimulus.pcs[port]["speed"]
        values = port_settings(rng, port, speed)
        values[reg.PORT_MTU] = 1518
        write_port(stimulus, port, values)
    stimulus.commit()
    stimulus.write(reg.FORWARD_CTRL, FORWARD)
    stimulus.write(reg.DEVICE_ID, rng.randrange(256))
    # The CPU is no VLAN member, so a flood on either side of a table command never reaches it
    for vid in VLANS:
        stimulus.vlan_write(vid, ALL_PORTS, rng.getrandbits(8))
    stimulus.vlan_write(PTP_VLAN, FAST_PORTS, rng.getrandbits(6))
    # Roaming entries as the bus leaves them, so a lookup's port is read back only when found
    tables = {}
    for vid in VLANS:
        for port in ETHERNET:
            stimulus.uc_insert(vid, packets.mac_bytes(station(port)), port)
        for index, mac in enumerate(ROAMING):
            stimulus.uc_insert(vid, packets.mac_bytes(mac), 1 + 2 * index)
            tables[(vid, mac)] = 1 + 2 * index
        for group in GROUPS:
            port_map = random_map(rng)
            stimulus.mc_insert(vid, group, port_map)
    stimulus.mc_insert(1, TRAP_GROUP, (1 << 2) | (1 << 4) | (1 << 6))
    stimulus.write(reg.TB_PPS_CTRL, (PPS_WIDTH << 16) | 1)
    # A first step leaves room for negative adjusts
    stimulus.write(reg.TB_SEC_LO, 0x1234)
    stimulus.write(reg.TB_SEC_HI, 0)
    stimulus.write(reg.TB_NS, 999_000_000)
    stimulus.write(reg.TB_CTRL, STEP)
    return tables


def table_event(stimulus, traffic, tables, rng, cycle):
    """A unicast move or delete, or a group rewrite or delete, with frames to its key around it."""
    vid = rng.choice(VLANS)
    if rng.random() < 0.5:
        mac = rng.choice(ROAMING)
        key = int.from_bytes(packets.mac_bytes(mac), "big")
        if rng.random() < 0.35:
            table_args(stimulus, vid, key, cycle - 30)
            operation = reg.TBL_OP_DELETE
            tables.pop((vid, mac), None)
        else:
            port = rng.choice(list(ETHERNET))
            table_args(stimulus, vid, key, cycle - 30, port=port)
            operation = reg.TBL_OP_INSERT
            tables[(vid, mac)] = port
        table = reg.TBL_UC

        def send(ingress, at):
            return traffic.unicast(ingress, at, mac, size=rng.randrange(64, 200))
    else:
        group = rng.choice(GROUPS)
        if rng.random() < 0.3:
            table_args(stimulus, vid, group, cycle - 30)
            operation = reg.TBL_OP_DELETE
        else:
            port_map = random_map(rng)
            table_args(stimulus, vid, group, cycle - 30, port_map=port_map)
            operation = reg.TBL_OP_INSERT
        table = reg.TBL_MC

        def send(ingress, at):
            if group == PTP_GROUP:
                return traffic.ptp(ingress, at)
            return traffic.group(ingress, at, group, size=rng.randrange(64, 200))
    stimulus.write(reg.TBL_CMD, operation | (table << 4) | (1 << 8), cycle=cycle)
    stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
    # A 10G sender always, so that commands fall between the early and final decisions
    traffic.burst(cycle, send, ingresses=rng.sample(range(6), 2) + [rng.choice((6, 7))])


def vlan_event(stimulus, traffic, rng, cycle):
    """New untag map of a VLAN while its tagged frames arrive."""
    vid = rng.choice(VLANS + (PTP_VLAN,))
    stimulus.write(reg.TBL_VID, vid, cycle=cycle - 30)
    stimulus.write(reg.TBL_MAP_LO, FAST_PORTS if vid == PTP_VLAN else ALL_PORTS)
    stimulus.write(reg.TBL_MAP_HI, 0)
    stimulus.write(reg.TBL_UNTAG_LO, rng.getrandbits(8))
    stimulus.write(reg.TBL_UNTAG_HI, 0)
    stimulus.write(reg.TBL_CMD, reg.TBL_OP_VLAN_WRITE | (reg.TBL_VLAN << 4), cycle=cycle)
    stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)

    def send(ingress, at):
        if vid == PTP_VLAN:
            return traffic.ptp(ingress, at)
        data = packets.test_frame(station(rng.choice([port for port in range(6)
                                                       if port != ingress])),
                                  source(ingress), rng.randrange(64, 200), traffic.tag, vid=vid)
        return traffic.send(ingress, at, data)
    traffic.burst(cycle, send, senders=3 if vid != PTP_VLAN else 2)


def lookup_event(stimulus, tables, rng, cycle):
    """Lookup of a roaming station; the port it reads back is checked where it is present."""
    vid = rng.choice(VLANS)
    mac = rng.choice(ROAMING)
    table_args(stimulus, vid, int.from_bytes(packets.mac_bytes(mac), "big"), cycle)
    stimulus.write(reg.TBL_CMD, reg.TBL_OP_LOOKUP | (reg.TBL_UC << 4) | (1 << 8))
    stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
    stimulus.read(reg.TBL_PORT, check=(vid, mac) in tables)


def commit_event(stimulus, traffic, rng, cycle):
    """New settings for a few ports, committed while frames cross both sides of them."""
    ports = rng.sample(list(ETHERNET), rng.randrange(1, 4))
    first = True
    for port in ports:
        values = port_settings(rng, port, stimulus.pcs[port]["speed"])
        values = {offset: value for offset, value in values.items() if rng.random() < 0.7}
        write_port(stimulus, port, values, cycle=cycle - 40 if first else 0)
        first = False
    stimulus.commit()
    if rng.random() < 0.5:
        # Written after the commit, so it stays in the shadow set and reads back as written
        port = rng.choice(list(ETHERNET))
        values = port_settings(rng, port, stimulus.pcs[port]["speed"])
        stimulus.write(reg.port_reg(port, reg.PORT_CFG), values[reg.PORT_CFG])
        stimulus.read(reg.port_reg(port, reg.PORT_CFG))
    # A long frame from a changed port across the commit, and short ones on both sides
    long_from = rng.choice(ports)
    speed = stimulus.pcs[long_from]["speed"]
    size = rng.randrange(1000, 1518)
    traffic.unicast(long_from, cycle - frame_cycles(size, speed) // 2,
                    station(rng.choice([port for port in ports + [0, 1] if port != long_from])),
                    size=size)

    def send(ingress, at):
        if ingress in ports and rng.random() < 0.5:
            return traffic.ptp(ingress, at)
        egress = rng.choice([port for port in ports + [2, 3] if port != ingress])
        return traffic.unicast(ingress, at, station(egress), size=rng.randrange(64, 200))
    traffic.burst(cycle, send, before=40, after=120)


def counter_event(stimulus, rng, cycle, live):
    first = True
    for _ in range(rng.randrange(2, 5)):
        port = rng.choice(list(ETHERNET) + [CPU])
        names = LIVE_COUNTERS if port < CPU else ("tx_frames", "tx_bytes")
        address = reg.counter_reg(port, rng.choice(names))
        stimulus.read(address, cycle=cycle if first else 0, check=False)
        stimulus.read(address + 4, check=False)
        live.append(address)
        first = False


def time_event(stimulus, traffic, rng, cycle, kind):
    if kind == "step":
        # Most steps land a few microseconds before a second ends
        nanoseconds = rng.choice((rng.randrange(999_990_000, 1_000_000_000),
                                  rng.randrange(10**9), 10**9 + rng.randrange(1000)))
        seconds = rng.choice((rng.getrandbits(32) | 2, rng.getrandbits(48) | 2))
        stimulus.write(reg.TB_SEC_LO, seconds & 0xFFFFFFFF, cycle=cycle - 40)
        stimulus.write(reg.TB_SEC_HI, seconds >> 32)
        stimulus.write(reg.TB_NS, nanoseconds)
        extra = rng.choice((0, 0, SNAPSHOT, ADJUST))
        stimulus.write(reg.TB_CTRL, STEP | extra, cycle=cycle)
    elif kind == "adjust":
        offset = rng.choice((rng.randrange(-10**9 + 1, 10**9), rng.randrange(-5000, 5000),
                             rng.choice((-1, 1)) * rng.randrange(10**9, 2**31)))
        stimulus.write(reg.TB_ADJUST_NS, offset & 0xFFFFFFFF, cycle=cycle - 20)
        stimulus.write(reg.TB_CTRL, ADJUST | rng.choice((0, 0, SNAPSHOT)), cycle=cycle)
    elif kind == "increment":
        trim = rng.choice((0, rng.randrange(-(1 << 24), 1 << 24)))
        stimulus.write(reg.TB_INCR_FRAC, tb.INCR_FRAC_RESET + trim, cycle=cycle)
    if kind != "increment" or rng.random() < 0.5:
        stimulus.write(reg.TB_CTRL, SNAPSHOT)
        for address in (reg.TB_SEC_LO, reg.TB_SEC_HI, reg.TB_NS, reg.TB_FRAC):
            stimulus.read(address)
    traffic.burst(cycle, traffic.ptp, senders=4, before=30, after=60, spacing=(10, 24))


def pps_event(stimulus, rng, cycle):
    """An input edge with the capture read around it, and a clear of capture valid."""
    edge = cycle + rng.randrange(20)
    stimulus.pps(1, cycle=edge)
    stimulus.pps(0, cycle=edge + PPS_HIGH)
    stimulus.read(reg.TB_PPS_SEC_LO, cycle=cycle)
    for address in (reg.TB_PPS_NS, reg.TB_PPS_FRAC, reg.TB_PPS_CTRL, reg.TB_PPS_SEC_LO,
                    reg.TB_PPS_SEC_HI, reg.TB_PPS_NS, reg.TB_PPS_FRAC, reg.TB_PPS_CTRL):
        stimulus.read(address)
    if rng.random() < 0.5:
        stimulus.write(reg.TB_PPS_CTRL, (PPS_WIDTH << 16) | 2 | 1)
        stimulus.read(reg.TB_PPS_CTRL)


def build(seed):
    stimulus, rng = new_case("meet_random", 8, seed, SPEEDS)
    stimulus.notes["table_either"] = True
    stimulus.notes["table_either_exact"] = True
    stimulus.notes["unsure_early_launch"] = True
    stimulus.notes["idle_from_wire"] = True
    tables = set_up(stimulus, rng)
    stimulus.go()

    traffic = Traffic(stimulus, rng)
    for ingress in ETHERNET:
        traffic.background(ingress, TRAFFIC_START, TRAFFIC_END)
    live = []
    kinds = ("table", "table", "table", "vlan", "lookup", "commit", "commit", "commit",
             "counters", "counters", "step", "adjust", "increment", "pps", "device")
    slots = range(FIRST_SLOT, TRAFFIC_END - SLOT, SLOT)
    for index, cycle in enumerate(slots):
        # The first slots run every kind once, the rest draw at random
        kind = kinds[index] if index < len(kinds) else rng.choice(kinds)
        cycle += rng.randrange(SLOT // 4)
        if kind == "table":
            table_event(stimulus, traffic, tables, rng, cycle)
        elif kind == "vlan":
            vlan_event(stimulus, traffic, rng, cycle)
        elif kind == "lookup":
            lookup_event(stimulus, tables, rng, cycle)
        elif kind == "commit":
            commit_event(stimulus, traffic, rng, cycle)
        elif kind == "counters":
            counter_event(stimulus, rng, cycle, live)
        elif kind in ("step", "adjust", "increment"):
            time_event(stimulus, traffic, rng, cycle, kind)
        elif kind == "pps":
            pps_event(stimulus, rng, cycle)
        elif kind == "device":
            stimulus.write(reg.DEVICE_ID, rng.randrange(256), cycle=cycle)
            traffic.burst(cycle, traffic.ptp, senders=2, before=20, after=40)
        if index % 9 == 4:
            body = packets.test_frame(station(rng.choice(list(ETHERNET))), packets.mac(0x99),
                                      rng.randrange(64, 600), traffic.tag) \
                if rng.random() < 0.6 else packets.ptp_event_udp(packets.mac(0x99), traffic.tag,
                                                                 rng.randrange(4))
            stimulus.inject(cycle + rng.randrange(-50, 50), random_map(rng), body)
            traffic.tag += 1
    stimulus.notes["live_counter_reads"] = 2 * len(live)
    # Each receive model sends its frames in file order, so they are put in cycle order
    stimulus.frames.sort(key=lambda frame: frame["cycle"])

    stimulus.read_counters(list(ETHERNET) + [CPU], reg.COUNTERS, cycle=TRAFFIC_END + DRAIN)
    stimulus.notes["max_cycles"] = 200_000
    return stimulus


def strobe_end(frame, speed, phase):
    """Cycle of the strobe that takes the /T/ of a captured frame."""
    return tb.strobe_after(frame.cycle, (frame.lane + 8 + len(frame.data)) // 16, speed, phase)


def check(tally, expected, log, matcher, scenario):
    check_either(tally, expected, matcher)
    check_live_counters(tally, expected, log, scenario)
    check_final_counters(tally, expected, log, matcher, scenario)
    check_exercised(tally, expected, log, scenario)


def check_either(tally, expected, matcher):
    """A frame that met a table command leaves with every copy of one side and nothing of the
    other, where both sides differ."""
    seen = {}
    for copy, _ in matcher.matched:
        seen.setdefault(copy.frame_id, []).append(copy)
    taken = [0, 0]
    for ident, (before, after) in sorted(expected.either_results.items()):
        copies = seen.get(ident, [])
        sides = []
        for side in (before, after):
            wanted = side["copies"]
            inside = all(any(copy is twin or expected.same_copy(copy, twin) for twin in wanted)
                         for copy in copies)
            ports = sorted(copy.egress for copy in copies)
            whole = ports == sorted(copy.egress for copy in wanted)
            if inside and (whole or not expected.either_must[ident]):
                sides.append(side)
        if len(sides) == 1:
            taken[sides[0] is after] += 1
        tally.check("either", bool(sides), f"frame {ident} left on "
                    f"{sorted(copy.egress for copy in copies)}, which is neither side of its "
                    f"table command: {sorted(copy.egress for copy in before['copies'])} before "
                    f"or {sorted(copy.egress for copy in after['copies'])} after")
    print(f"frames that met a table command: {taken[0]} left as before it, {taken[1]} as after "
          "it, the rest fit both")


def counter_events(expected, log, scenario, port, name):
    """(earliest, latest) pin cycle of every event that the counter counts."""
    phase = {int(number): pcs["tx_phase"] for number, pcs in scenario["pcs"].items()}
    speed = {int(number): pcs["speed"] for number, pcs in scenario["pcs"].items()}
    events = []
    if name in ("rx_frames", "rx_bytes", "drop_oversize"):
        for ident, (rx_port, sof, _) in log.rx.items():
            if rx_port != port:
                continue
            result = expected.results.get(ident, {})
            if name == "drop_oversize" and result.get("error") != "oversize":
                continue
            weight = 1
            if name == "rx_bytes":
                length = len(expected.frames[ident]["data"]) // 2
                weight = (length, length)
                if result.get("error") == "oversize":
                    weight = (min(result["mtu"], length), length)
            events.append((sof, log.rx_end.get(ident, sof), weight))
    elif port == CPU:
        for beats in log.cpu_frames():
            if len(beats) > 1:
                length = (beats[0][1] >> 32) & 0x3FFF
                weight = 1 if name == "tx_frames" else (length + 4, length + 4)
                events.append((beats[0][0], beats[-1][0], weight))
    else:
        for frame in log.tx:
            if frame.port == port:
                weight = 1 if name == "tx_frames" else (len(frame.data), len(frame.data))
                events.append((frame.cycle, strobe_end(frame, speed[port], phase[port]), weight))
    return events


def check_live_counters(tally, expected, log, scenario):
    """A counter read in traffic holds every event up to some cycle between its request and its
    response. An event counts as surely in once its frame has ended COUNT_SLACK cycles before
    the request, and as surely out while its frame has not started by the response."""
    reads = [read for read in log.reads if reg.CNT_BASE <= read[2] < reg.CNT_BASE + 0x4000]
    live = reads[:scenario["notes"]["live_counter_reads"]]
    last = {}
    for low, high in zip(live[0::2], live[1::2]):
        issue, done, address, value, _ = low
        port, offset = divmod(address - reg.CNT_BASE, reg.CNT_STRIDE)
        name = reg.COUNTERS[offset // 8]
        tally.check("live-counter", high[2] == address + 4 and high[3] == 0,
                    f"high half of {name} of port {port} at {high[0]} reads {high[3]:08x}")
        low_bound = high_bound = 0
        for start, end, weight in counter_events(expected, log, scenario, port, name):
            first, second = (weight, weight) if isinstance(weight, int) else weight
            if end + COUNT_SLACK < issue:
                low_bound += first
            if start <= done:
                high_bound += second
        tally.check("live-counter", low_bound <= value <= high_bound,
                    f"{name} of port {port} read from {issue} to {done} gives {value}, outside "
                    f"{low_bound} to {high_bound}")
        tally.check("live-counter", value >= last.get(address, 0),
                    f"{name} of port {port} fell from {last.get(address)} to {value}")
        last[address] = value


def final_reads(log, scenario):
    reads = [read for read in log.reads if reg.CNT_BASE <= read[2] < reg.CNT_BASE + 0x4000]
    values = {}
    for low, high in zip(reads[scenario["notes"]["live_counter_reads"]::2],
                         reads[scenario["notes"]["live_counter_reads"] + 1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        values[(port, reg.COUNTERS[offset // 8])] = low[3] | (high[3] << 32)
    return values


def check_final_counters(tally, expected, log, matcher, scenario):
    """The counters that the common checks leave out, once the traffic has stopped."""
    values = final_reads(log, scenario)
    tally.check("final-counter", len(values) == (CPU + 1) * reg.NUM_COUNTERS,
                f"{len(values)} final counters read")
    lengths = {port: [] for port in range(CPU + 1)}
    for ident, (port, _, _) in log.rx.items():
        result = expected.results.get(ident, {})
        length = len(expected.frames[ident]["data"]) // 2
        cut = min(length, result["mtu"]) if result.get("error") == "oversize" else length
        lengths[port].append((length, cut, result))
    for port in ETHERNET:
        frames = lengths[port]
        # An oversize frame may count its bytes and size as received or as cut at the MTU, but
        # the same way for every frame
        for choice in (0, 1):
            counted = [frame[choice] for frame in frames]
            fits = values.get((port, "rx_bytes")) == sum(counted)
            fits = fits and all(values.get((port, name)) == sum(
                1 for length in counted if low <= length <= high)
                for name, (low, high) in zip(reg.COUNTERS[4:11], SIZE_BINS))
            if fits:
                break
        tally.check("final-counter", fits, f"port {port} rx_bytes {values.get((port, 'rx_bytes'))}"
                    f" and size bins {[values.get((port, name)) for name in reg.COUNTERS[4:11]]}"
                    f" fit neither reading of its {sum(frame[0] != frame[1] for frame in frames)} "
                    f"oversize frames: {sum(frame[0] for frame in frames)} or "
                    f"{sum(frame[1] for frame in frames)} bytes")
        sent = [frame for frame in log.tx if frame.port == port]
        tally.check("final-counter", values.get((port, "tx_bytes")) == sum(
            len(frame.data) for frame in sent), f"port {port} tx_bytes "
            f"{values.get((port, 'tx_bytes'))}, {sum(len(frame.data) for frame in sent)} sent")
        crowded = sum(1 for _, _, result in frames if result.get("crowded"))
        for name, wanted in (("drop_vlan", 0), ("drop_disabled", 0), ("drop_stopped", 0),
                             ("speed_hold", 0)):
            tally.check("final-counter", values.get((port, name)) == wanted,
                        f"port {port} {name} reads {values.get((port, name))}")
        tally.check("final-counter", (values.get((port, "drop_admission")) or 0) <= crowded,
                    f"port {port} drop_admission reads {values.get((port, 'drop_admission'))} with "
                    f"{crowded} frames the model could not surely admit")
        # Each stomp of a copy that only the early decision named is seen on the wire
        stomps = sum(1 for copy, _ in matcher.matched
                     if copy.ingress == port and getattr(copy, "decision_stomp", False))
        tally.check("final-counter", values.get((port, "decision_stomp")) == stomps,
                    f"port {port} decision_stomp reads {values.get((port, 'decision_stomp'))}, "
                    f"{stomps} such copies stomped on the wire")
        # Copies that left before their frame had ended were cut through, and copies that
        # had to wait for the end were stored
        cut = stored = 0
        for copy, frame in matcher.matched:
            if copy.egress != port:
                continue
            end = log.rx_end.get(copy.frame_id)
            if copy.ingress < CPU and end is not None and frame.cycle < end:
                cut += 1
            elif copy.store_after is not None:
                stored += 1
        tx_cut, tx_stored = values.get((port, "tx_cut")), values.get((port, "tx_stored"))
        tally.check("final-counter", tx_cut is not None and tx_stored is not None
                    and tx_cut + tx_stored == len(sent) and tx_cut >= cut and tx_stored >= stored,
                    f"port {port} tx_cut {tx_cut} and tx_stored {tx_stored} for {len(sent)} "
                    f"frames sent, at least {cut} cut through and {stored} stored")
    delivered = [beats for beats in log.cpu_frames() if len(beats) > 1]
    wanted = {"tx_frames": len(delivered), "tx_stored": len(delivered), "tx_bytes": sum(
        ((beats[0][1] >> 32) & 0x3FFF) + 4 for beats in delivered)}
    for name in reg.COUNTERS:
        if name in wanted or name in ("drop_cpu_limit", "drop_admission"):
            continue
        wanted[name] = 0
    for name, value in wanted.items():
        tally.check("final-counter", values.get((CPU, name)) == value,
                    f"CPU port {name} reads {values.get((CPU, name))}, expected {value}")


def check_exercised(tally, expected, log, scenario):
    """The run met each kind of request it was built for."""
    start = log.epochs.get(1) or 0
    writes = [(done, address, data) for _, done, address, data, _ in log.writes if done > start]
    commits = [done for done, address, data in writes if address == reg.COMMIT and data & 1]
    steps = [done for done, address, data in writes if address == reg.TB_CTRL and data & STEP]
    adjusts = [done for done, address, data in writes if address == reg.TB_CTRL and data & ADJUST]
    straddled = 0
    for commit in commits:
        straddled += any(sof < commit < log.rx_end.get(ident, sof)
                         for ident, (_, sof, _) in log.rx.items())
    oversize = sum(1 for result in expected.results.values() if result.get("error") == "oversize")
    # 10G frames whose early decision (V1 + 3) and final decision (taken here as V3 + 3, which
    # the interface does not state) lie on either side of a command's write or done poll
    commands = [done for _, done, address, *_ in log.writes if address == reg.TBL_CMD]
    polls = sorted(done for _, done, address, *_ in log.polls if address == reg.TBL_STATUS)
    split = 0
    for ident in expected.either_results:
        port, sof, _ = log.rx[ident]
        if scenario["pcs"][str(port)]["speed"] != SPEED_10G:
            continue
        phase = scenario["pcs"][str(port)]["rx_phase"]
        early = tb.strobe_after(sof, 1, SPEED_10G, phase) + tb.DECISION_DELAY
        final = tb.strobe_after(sof, 3, SPEED_10G, phase) + tb.DECISION_DELAY
        for written in commands:
            finished = next((cycle for cycle in polls if cycle > written), written)
            split += early <= finished and final >= written
    stamped = sum(1 for copy in expected.copies if copy.uses_time())
    print(f"meetings: {len(expected.either_results)} frames on both sides of a table command, "
          f"{straddled} of {len(commits)} commits during a frame, {len(steps)} steps, "
          f"{len(adjusts)} adjusts, {oversize} oversize frames, {stamped} copies stamped or "
          f"corrected, {split} 10G frames whose two decisions may straddle a command")
    tally.check("exercised", len(expected.either_results) >= 10,
                f"only {len(expected.either_results)} frames met a table command on both sides")
    tally.check("exercised", straddled >= 3, f"only {straddled} commits fell inside a frame")
    tally.check("exercised", len(steps) >= 1 and len(adjusts) >= 1,
                f"{len(steps)} steps and {len(adjusts)} adjusts in traffic")

