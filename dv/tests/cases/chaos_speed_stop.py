"""Random traffic under random speed commits, port stops and soft resets, then a clean phase.

Every ingress sends unicast, multicast and PTP frames of 64 to 9,216 bytes, tagged and
untagged, at random gaps and in short bursts. Ports start at random speeds, some store and
forward, some correct PTP and one adds a trailer. While the traffic runs, COMMITs flip the
speed of one to three random ports, with the PCS models taking the new pattern at the first
frame gap, and random ports are disabled or put in soft reset for 8 to 1,500 cycles. A frame
reaches each restarted port in its restart cycle or just after it. Once every port runs
again and the buffers have drained, every ingress sends to every other port, and each of
those copies must leave whole as the model gives it.

Every copy of the chaos phase leaves whole, leaves stomped or cut short, or is dropped and
counted once. Whether a copy that was not sent is counted at its ingress or at its egress
does not show at the pins, so their sum is checked against the copies decided, with frames
whose /S/ falls at the edges of an ingress stop allowed either way.
"""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station
from model import ethernet as eth
from model import packets
from model import registers as reg
from model import speed as speed_rule
from model import timebase as tb
from speed_sweep import SPEED_NAMES, check_launch, earliest_departure
from stop_common import CONTROL, DECIDED, DROP_STOPPED, RESTART_BEFORE, stop_windows

TAGGED_VID = 10
PTP_GROUP = 0xE0000181
GROUPS = (0xE1070001, 0xE1070002, 0xE1070003, 0xE1070004)
JUMBO_MTU = 9216
PLAIN_MTU = 1522
JUMBO_PORTS = 2

# Chaos phase, the drain after it and the clean phase, in cycles of the run's epoch
CHAOS_START = 60
CHAOS_END = 40000
QUIET_END = 2500
JUMBO_QUIET_END = 9000
DRAIN = 3500
CLEAN_GAP = 40
COUNTER_WAIT = 1500

# Offered load of each ingress against the 10G line rate, and its bursts
LOAD = 0.3
BURST_CHANCE = 0.08
BURST_FRAMES = (3, 6)
JUMBO_CHANCE = 0.012
JUMBO_SIZES = (2048, 9216)

# Speed commits and stops
COMMIT_SPACING = (600, 1800)
COMMIT_PORTS = (1, 3)
STOP_SPACING = (400, 1600)
STOP_LENGTHS = ((8, 60), (60, 400), (400, 1500))
STOP_REST = 80
BUSY_READ_AFTER = 20
BUSY_READ_LENGTH = 80
# Cycles between bus groups, and the cycles a group takes per access
BUS_GAP = 6
BUS_ACCESS = 6

COUNTED = ("rx_frames", "rx_bytes", "tx_frames", "tx_bytes", "rx_64", "rx_65_127",
           "rx_128_255", "rx_256_511", "rx_512_1023", "rx_1024_1518", "rx_1519_max",
           "drop_fcs", "drop_runt", "drop_oversize", "drop_code", "drop_vlan",
           "drop_admission", "drop_cpu_limit", "drop_disabled", "tx_cut", "tx_stored",
           "tx_stomped", "decision_stomp", "speed_hold")
BINS = ((64, 64, "rx_64"), (65, 127, "rx_65_127"), (128, 255, "rx_128_255"),
        (256, 511, "rx_256_511"), (512, 1023, "rx_512_1023"), (1024, 1518, "rx_1024_1518"),
        (1519, 1 << 20, "rx_1519_max"))
ZERO_COUNTERS = ("drop_fcs", "drop_runt", "drop_oversize", "drop_vlan", "drop_admission",
                 "drop_cpu_limit", "decision_stomp")


def plain_size(rng):
    pick = rng.random()
    if pick < 0.35:
        return 64
    if pick < 0.6:
        return rng.randrange(65, 256)
    if pick < 0.85:
        return rng.randrange(256, 1024)
    return rng.randrange(1024, 1519)


class Plan:
    """Ports, tables and the frames of one seed."""

    def __init__(self, stimulus, rng):
        self.stimulus = stimulus
        self.rng = rng
        ports = list(range(stimulus.num_ports))
        speeds = [SPEED_10G, SPEED_25G] * (len(ports) // 2)
        rng.shuffle(speeds)
        self.speed = dict(zip(ports, speeds))
        self.cut = {port: int(rng.random() < 0.7) for port in ports}
        self.ptp = {port: int(rng.random() < 0.5) for port in ports}
        self.trailer = {port: 0 for port in ports}
        self.trailer[rng.choice(ports)] = rng.choice((1, 2))
        self.jumbo = set(rng.sample(ports, JUMBO_PORTS))
        self.mtu = {port: JUMBO_MTU if port in self.jumbo else PLAIN_MTU for port in ports}
        self.untag = rng.randrange(1 << len(ports))
        self.groups = {}
        for vid in (1, TAGGED_VID):
            for group in GROUPS + (PTP_GROUP,):
                self.groups[(vid, group)] = sum(1 << port
                                                for port in rng.sample(ports, rng.randrange(2, 5)))
        self.tag = 0
        stimulus.notes["maps"] = {}
        stimulus.notes["clean"] = []

    def config_value(self, port):
        return (self.speed[port] | (self.cut[port] << 1) | (self.trailer[port] << 2)
                | (self.ptp[port] << 4))

    def frame(self, ingress, cycle, size, kind, vid, lane=None, clean=False, egress=None):
        """A frame whose payload carries its own number; its port map goes to the notes."""
        stimulus = self.stimulus
        tag = self.tag
        self.tag += 1
        sa = source(ingress)
        if kind == "unicast":
            if egress is None:
                egress = self.rng.choice([port for port in range(stimulus.num_ports)
                                          if port != ingress])
            data = packets.test_frame(station(egress), sa, size, tag, vid=vid)
            port_map = 1 << egress
        elif kind == "multicast":
            group = self.rng.choice(GROUPS)
            data = packets.multicast_frame(group, sa, size, tag, vid=vid)
            port_map = self.groups[(vid or 1, group)]
        else:
            checksum = 0 if self.rng.random() < 0.3 else None
            data = packets.ptp_event_udp(sa, tag, self.rng.randrange(4),
                                         correction=self.rng.randrange(1 << 40), vid=vid,
                                         length=size, checksum=checksum)
            port_map = self.groups[(vid or 1, PTP_GROUP)]
        port_map &= ~(1 << ingress)
        if lane is None:
            lane = self.rng.choice((-1, 0, 8))
        ident = stimulus.frame(ingress, cycle, data, lane=lane)
        stimulus.notes["maps"][str(ident)] = port_map
        if clean:
            stimulus.notes["clean"].append(ident)
        return ident

    def random_frame(self, ingress, cycle, size=None):
        pick = self.rng.random()
        kind = "unicast" if pick < 0.55 else ("multicast" if pick < 0.85 else "ptp")
        if size is None:
            size = plain_size(self.rng)
            if kind == "ptp":
                size = self.rng.randrange(90, 400)
        vid = TAGGED_VID if self.rng.random() < 0.4 else None
        self.frame(ingress, cycle, size, kind, vid)
        return size


def traffic(plan, ingress, rng):
    """Random frames of one ingress through the chaos phase."""
    cycle = CHAOS_START + rng.randrange(200)
    burst = 0
    while cycle < CHAOS_END - QUIET_END:
        size = None
        if (ingress in plan.jumbo and cycle < CHAOS_END - JUMBO_QUIET_END
                and rng.random() < JUMBO_CHANCE):
            size = rng.randrange(*JUMBO_SIZES)
        sent = plan.random_frame(ingress, cycle, size)
        wire = frame_cycles(sent, SPEED_10G)
        if sent > PLAIN_MTU:
            # Nothing else until the jumbo's copies have surely left, so that admission
            # always finds room for a frame of the MTU
            cycle += 3 * wire + 800
            continue
        if burst:
            burst -= 1
            cycle += wire
        elif rng.random() < BURST_CHANCE:
            burst = rng.randrange(*BURST_FRAMES)
            cycle += wire
        else:
            cycle += wire + int(rng.expovariate(LOAD / wire) * (1 - LOAD))


def chaos_events(plan, rng):
    """Speed commits and stops at random times, as bus groups (cycle, kind, arguments)."""
    ports = list(range(plan.stimulus.num_ports))
    events = []
    cycle = CHAOS_START + rng.randrange(*COMMIT_SPACING)
    while cycle < CHAOS_END - QUIET_END:
        chosen = rng.sample(ports, rng.randrange(COMMIT_PORTS[0], COMMIT_PORTS[1] + 1))
        events.append((cycle, "commit", chosen))
        cycle += rng.randrange(*COMMIT_SPACING)
    free_from = {port: 0 for port in ports}
    cycle = CHAOS_START + rng.randrange(*STOP_SPACING)
    while cycle < CHAOS_END - QUIET_END:
        port = rng.choice([port for port in ports if free_from[port] <= cycle] or [None])
        if port is not None:
            low, high = rng.choice(STOP_LENGTHS)
            length = rng.randrange(low, high)
            kind = rng.choice(("soft", "disable"))
            events.append((cycle, "stop", (port, kind, length)))
            free_from[port] = cycle + length + STOP_REST
        cycle += rng.randrange(*STOP_SPACING)
    return sorted(events, key=lambda event: event[0])


def schedule(plan, rng, events):
    """Emit the bus groups in cycle order, each after the one before has surely ended."""
    stimulus = plan.stimulus
    groups = []
    for cycle, kind, arguments in events:
        if kind == "commit":
            groups.append((cycle, "commit", arguments))
        else:
            port, how, length = arguments
            groups.append((cycle, "stop", (port, how, length)))
            if length >= BUSY_READ_LENGTH:
                groups.append((cycle + BUSY_READ_AFTER, "busy", port))
            groups.append((cycle + length, "restart", port))
    groups.sort(key=lambda group: group[0])
    bus_free = 0
    stops = stimulus.notes["stops"]
    open_stop = {}
    for cycle, kind, arguments in groups:
        cycle = max(cycle, bus_free + BUS_GAP)
        if kind == "commit":
            for port in arguments:
                plan.speed[port] = 1 - plan.speed[port]
                stimulus.write(reg.port_reg(port, reg.PORT_CFG), plan.config_value(port),
                               cycle=cycle)
            commit = cycle + BUS_ACCESS * len(arguments)
            for port in arguments:
                stimulus.change_speed_at_gap(port, plan.speed[port], commit)
            stimulus.write(reg.COMMIT, 1, cycle=commit)
            stimulus.notes["commits"].append((commit, arguments))
            bus_free = commit + BUS_ACCESS
        elif kind == "stop":
            port, how, length = arguments
            stimulus.write(reg.port_reg(port, reg.PORT_CTRL), CONTROL[how], cycle=cycle)
            open_stop[port] = {"port": port, "kind": how, "at": cycle, "length": length,
                               "probes": []}
            stops.append(open_stop[port])
            bus_free = cycle + BUS_ACCESS
        elif kind == "busy":
            stimulus.read(reg.port_reg(arguments, reg.PORT_STATUS), cycle=cycle, check=False)
            stimulus.notes["busy_reads"].append(arguments)
            bus_free = cycle + BUS_ACCESS
        else:
            port = arguments
            stimulus.write(reg.port_reg(port, reg.PORT_CTRL), 0x1, cycle=cycle)
            # A frame in the restart cycle itself, the first in which the port runs again
            # on an idle bus, or a cycle later, and one to the port from another ingress
            first = cycle + 2 + rng.randrange(2)
            other = rng.choice([other for other in range(stimulus.num_ports) if other != port])
            open_stop[port]["probes"].append(
                plan.frame(port, first, 64, "unicast", None, lane=0, egress=other))
            open_stop[port]["probes"].append(
                plan.frame(other, first + 20, 64, "unicast", None, egress=port))
            bus_free = cycle + BUS_ACCESS
    return bus_free


def clean_phase(plan, rng, start):
    """Every ingress sends to every other port, a frame at a time. A jumbo port sends its
    jumbo last, so that admission never meets it."""
    stimulus = plan.stimulus
    end = start
    for ingress in range(stimulus.num_ports):
        cycle = start + rng.randrange(40)
        targets = [port for port in range(stimulus.num_ports) if port != ingress]
        rng.shuffle(targets)
        kinds = [("unicast", port) for port in targets] + [("multicast", None), ("ptp", None)]
        rng.shuffle(kinds)
        if ingress in plan.jumbo:
            kinds.append(("unicast", targets[0]))
        for index, (kind, egress) in enumerate(kinds):
            size = plain_size(rng) if kind != "ptp" else rng.randrange(90, 400)
            if index == len(targets) + 2:
                size = JUMBO_MTU
            vid = TAGGED_VID if rng.random() < 0.4 else None
            plan.frame(ingress, cycle, size, kind, vid, clean=True, egress=egress)
            wire = frame_cycles(size, SPEED_10G)
            end = max(end, cycle + int(2.2 * wire) + 500)
            cycle += wire + CLEAN_GAP + rng.randrange(CLEAN_GAP)
            if ingress in plan.jumbo:
                # Each frame gone before the next, so that admission, which reserves a
                # frame of the 9,216-byte MTU, surely finds room
                cycle += int(1.5 * wire) + CLEAN_GAP
    return end


def build(seed, ports=8):
    stimulus, rng = new_case("chaos_speed_stop", ports, seed)
    plan = Plan(stimulus, rng)
    for port in range(ports):
        stimulus.set_speed(port, plan.speed[port], rx_phase=rng.randrange(tb.PATTERN_PERIOD))
    stimulus.notes.update({"speed_rule": True, "stop_rule": True, "strict_restart": True,
                           "store_either": True, "idle_from_pins": True, "stops": [],
                           "commits": [],
                           "busy_reads": [], "cut": plan.cut})
    per_port = {port: {"speed": plan.speed[port], "cut": plan.cut[port],
                       "ptp": plan.ptp[port], "trailer": plan.trailer[port],
                       "mtu": plan.mtu[port]} for port in range(ports)}
    configure(stimulus, per_port=per_port)
    stimulus.vlan_write(TAGGED_VID, (1 << ports) - 1, plan.untag)
    for vid in (1, TAGGED_VID):
        for port in range(ports):
            stimulus.uc_insert(vid, packets.mac_bytes(station(port)), port)
    for (vid, group), port_map in sorted(plan.groups.items()):
        stimulus.mc_insert(vid, group, port_map)
    stimulus.go()

    for ingress in range(ports):
        traffic(plan, ingress, rng)
    bus_free = schedule(plan, rng, chaos_events(plan, rng))

    # Status once everything has drained, then the clean phase and the counters
    clean_start = max(CHAOS_END, bus_free) + DRAIN
    for port in range(ports):
        stimulus.read(reg.port_reg(port, reg.PORT_STATUS), cycle=clean_start - 200 if port == 0
                      else 0, check=False)
    clean_end = clean_phase(plan, rng, clean_start)
    stimulus.notes["clean_start"] = clean_start
    first = True
    for port in range(ports + 1):
        for name in COUNTED + ("drop_stopped",):
            address = (reg.CNT_BASE + port * reg.CNT_STRIDE + DROP_STOPPED * 8
                       if name == "drop_stopped" else reg.counter_reg(port, name))
            stimulus.read(address, cycle=clean_end + COUNTER_WAIT if first else 0, check=False)
            stimulus.read(address + 4, check=False)
            first = False
    stimulus.notes["max_cycles"] = clean_end + COUNTER_WAIT + 30000
    # Each PCS model takes its port's frames in the order of the file
    stimulus.frames.sort(key=lambda frame: (frame["epoch"], frame["cycle"]))
    stimulus.drain = 2000
    return stimulus


# Checks

def counter_values(log):
    values = {}
    reads = [read for read in log.reads if reg.CNT_BASE <= read[2] < reg.CNT_BASE + 0x4000]
    for low, high in zip(reads[0::2], reads[1::2]):
        if high[2] != low[2] + 4:
            continue
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        name = "drop_stopped" if offset // 8 == DROP_STOPPED else reg.COUNTERS[offset // 8]
        values[(port, name)] = low[3] | (high[3] << 32)
    return values


def status_reads(log):
    """(issue, done, port, busy) of every PORT_STATUS read."""
    found = []
    for issue, done, address, data, _ in log.reads:
        if reg.PORT_BASE <= address < reg.CNT_BASE:
            port, offset = divmod(address - reg.PORT_BASE, reg.PORT_STRIDE)
            if offset == reg.PORT_STATUS:
                found.append((issue, done, port, data & 1))
    return found


def captures(matcher):
    """{(frame, egress): [capture]} of the captures the matcher named, and the count of the
    captures that only a reset window explains."""
    named = {}
    for copy, frame in matcher.matched:
        if copy.ingress < matcher.expected.num_ports:
            named.setdefault((copy.frame_id, frame.port), []).append(frame)
    return named, len(matcher.casualties)


def egress_cut(frame):
    """A capture cut short by its egress's stop carries no FCS of its own bytes."""
    return frame.error and (len(frame.data) < 4 or eth.stomp(frame.data[:-4]) != frame.data)


def check_outcomes(tally, expected, log, matcher, scenario, windows):
    """Every decided copy is seen once or counted once, and nothing queued before a stop
    leaves after its restart or while its port is stopped."""
    num_ports = scenario["num_ports"]
    maps = {int(ident): value for ident, value in scenario["notes"]["maps"].items()}
    named, casualties = captures(matcher)
    for (ident, port), frames in named.items():
        tally.check("once", len(frames) == 1, f"frame {ident} left port {port} {len(frames)} "
                    f"times, at {[frame.cycle for frame in frames]}")

    sure = {}
    unsure = {}
    for ident, (ingress, sof, _) in log.rx.items():
        ports = {port for port in range(num_ports) if (maps[ident] >> port) & 1}
        edge = False
        for port, _, begin, end in windows:
            if port != ingress:
                continue
            if begin - DECIDED <= sof <= begin or end - 2 <= sof <= end:
                edge = True
            elif begin < sof < end - 2:
                ports = set()
        result = expected.results.get(ident, {})
        model_ports = set() if result.get("ignored") else {
            copy.egress for copy in expected.copies if copy.frame_id == ident}
        if not edge and result.get("error") is None:
            tally.check("decision", model_ports <= ports and (result.get("ignored")
                                                              or model_ports >= ports),
                        f"frame {ident}: the model gives egresses {sorted(model_ports)}, the "
                        f"tables {sorted(ports)}")
        for egress in range(num_ports):
            if (ident, egress) in named and egress not in ports and not edge:
                tally.check("copies", False, f"frame {ident} from port {ingress} left port "
                            f"{egress}, which its forwarding decision does not name")
        target = unsure if edge else sure
        target[ingress] = target.get(ingress, 0) + len(ports)

    # Nothing leaves a stopped egress, nothing queued before its restart leaves after it, and
    # a frame cut by its ingress's stop never leaves good
    for port, _, begin, end in windows:
        for (ident, egress), frames in named.items():
            ingress, sof, _ = log.rx[ident]
            for frame in frames:
                if egress == port and begin < frame.cycle < end:
                    tally.check("stale", False, f"port {port} sent frame {ident} at "
                                f"{frame.cycle} while stopped from {begin} to {end}")
                if egress == port and frame.cycle > end and sof < end - RESTART_BEFORE:
                    tally.check("stale", False, f"frame {ident} from port {ingress}, /S/ in at "
                                f"{sof}, left port {port} at {frame.cycle} after its stop "
                                f"from {begin} to {end}")
                if (ingress == port and sof < begin < log.rx_end.get(ident, sof)
                        and not (frame.error or frame.broken)):
                    tally.check("stale", False, f"frame {ident}, arriving on port {port} when "
                                f"it stopped at {begin}, left port {egress} at {frame.cycle} "
                                "with a good FCS")
    tally.check("stale", True)

    counters = counter_values(log)
    stopped = sum(counters.get((port, "drop_stopped"), 0) for port in range(num_ports + 1))
    disabled = sum(counters.get((port, "drop_disabled"), 0) for port in range(num_ports + 1))
    seen = sum(len(frames) for frames in named.values()) + casualties
    low = sum(sure.values())
    high = low + sum(unsure.values())
    for ingress in range(num_ports):
        fed = sum(len(frames) for (ident, _), frames in named.items()
                  if log.rx[ident][0] == ingress)
        ceiling = sure.get(ingress, 0) + unsure.get(ingress, 0) + casualties
        dropped = counters.get((ingress, "drop_disabled"), 0)
        tally.check("count-ingress", fed + dropped <= ceiling,
                    f"ingress {ingress}: {fed} copies seen and {dropped} counted as "
                    f"drop_disabled, above the {ceiling} copies decided")
    counted = seen + disabled + stopped
    print(f"stops: {len(windows)}, copies {low} sure and {high - low} unsure, {seen} seen "
          f"({casualties} too short to name), {disabled} counted as drop_disabled and "
          f"{stopped} as drop_stopped")
    tally.check("count", low <= counted <= high,
                f"{seen} copies seen, {disabled} counted as drop_disabled and {stopped} as "
                f"drop_stopped, {counted} in all, against {low} to {high} copies decided")
    return named


def check_counter_set(tally, expected, log, matcher, scenario, named):
    """Counters that the generic checker leaves alone: bytes, size bins, the cut and stored
    split, the drops this case never causes and the CPU port's."""
    num_ports = scenario["num_ports"]
    counters = counter_values(log)
    for port in range(num_ports + 1):
        for name in COUNTED + ("drop_stopped",):
            tally.check("counter-read", (port, name) in counters,
                        f"no read of port {port} {name}")
    first_read = min((read[0] for read in log.reads if read[2] >= reg.CNT_BASE),
                     default=None)
    if first_read is None:
        return

    # Receive side
    for port in range(num_ports):
        exact = {name: 0 for _, _, name in BINS}
        loose = {name: 0 for _, _, name in BINS}
        byte_low = byte_high = 0
        for ident, (ingress, sof, _) in log.rx.items():
            if ingress != port or expected.results.get(ident, {}).get("ignored"):
                continue
            length = len(expected.frames[ident]["data"]) // 2
            eof = log.rx_end.get(ident, sof)
            if expected.cut_by_stop(port, sof, eof):
                # A frame cut by a stop counts the bytes it got in before the stop, in the bin
                # of that length or none
                byte_high += length
                for lowest, _, name in BINS:
                    if lowest <= length:
                        loose[name] += 1
                continue
            byte_low += length
            byte_high += length
            for lowest, highest, name in BINS:
                if lowest <= length <= highest:
                    exact[name] += 1
        value = counters.get((port, "rx_bytes"))
        tally.check("counter", value is not None and byte_low <= value <= byte_high,
                    f"port {port} rx_bytes reads {value}, expected {byte_low} to {byte_high}")
        binned = 0
        for _, _, name in BINS:
            value = counters.get((port, name), -1)
            binned += max(value, 0)
            tally.check("counter", exact[name] <= value <= exact[name] + loose[name],
                        f"port {port} {name} reads {value}, expected {exact[name]} to "
                        f"{exact[name] + loose[name]}")
        cut_frames = sum(1 for ident, (ingress, sof, _) in log.rx.items()
                         if ingress == port and not expected.results.get(ident, {}).get("ignored")
                         and expected.cut_by_stop(port, sof, log.rx_end.get(ident, sof)))
        total = sum(exact.values())
        tally.check("counter", total <= binned <= total + cut_frames,
                    f"port {port} size bins add up to {binned}, expected {total} to "
                    f"{total + cut_frames}")
        for name in ZERO_COUNTERS:
            value = counters.get((port, name))
            tally.check("counter", value == 0, f"port {port} {name} reads {value}, and this "
                        "case sends no bad frame, keeps room in every buffer and sends "
                        "nothing to the CPU")

    # Transmit side
    kinds = {}
    for copy, frame in matcher.matched:
        kinds[id(frame)] = copy
    for port in range(num_ports):
        frames = [frame for frame in log.tx if frame.port == port and frame.cycle < first_read]
        clean = sum(len(frame.data) for frame in frames if not (frame.error or frame.broken))
        stomped = sum(len(frame.data) for frame in frames
                      if frame.error and not egress_cut(frame))
        value = counters.get((port, "tx_bytes"))
        tally.check("counter", value is not None and clean <= value <= clean + stomped,
                    f"port {port} tx_bytes reads {value}, {clean} bytes in whole frames and "
                    f"{stomped} in stomped ones")
        cut = counters.get((port, "tx_cut"), -1)
        stored = counters.get((port, "tx_stored"), -1)
        sent = counters.get((port, "tx_frames"), -1)
        tally.check("counter", cut + stored == sent, f"port {port} tx_cut {cut} and tx_stored "
                    f"{stored} do not add up to tx_frames {sent}")
        # Only copies that are stored or cut through by any reading of the two counters
        surely_stored = surely_cut = 0
        for frame in frames:
            copy = kinds.get(id(frame))
            if copy is None:
                continue
            eof = log.rx_end.get(copy.frame_id, copy.sof_cycle)
            if copy.store_after is not None and frame.cycle > eof:
                surely_stored += 1
            if copy.fixed_cycle == frame.cycle and frame.cycle < eof:
                surely_cut += 1
        tally.check("counter", stored >= surely_stored, f"port {port} tx_stored {stored}, "
                    f"below the {surely_stored} copies that the model stores whole")
        tally.check("counter", cut >= surely_cut, f"port {port} tx_cut {cut}, below the "
                    f"{surely_cut} copies that the model sends on the fast path")
    cpu = num_ports
    for name in COUNTED + ("drop_stopped",):
        value = counters.get((cpu, name))
        tally.check("counter", value == 0, f"CPU port {name} reads {value}, and no frame goes "
                    "to or comes from the CPU")


def check_status(tally, log, scenario, windows):
    """PORT_STATUS.busy reads 1 while its port is stopped and 0 once everything drained."""
    clean_reads = 0
    stopped_reads = 0
    for issue, done, port, busy in status_reads(log):
        inside = any(window_port == port and begin <= issue and done < end
                     for window_port, _, begin, end in windows)
        if inside:
            stopped_reads += 1
            tally.check("busy", busy == 1, f"port {port} PORT_STATUS.busy reads 0 at {issue}, "
                        "while the port is stopped")
        elif issue > max((end for *_, end in windows), default=0) + DRAIN // 2:
            clean_reads += 1
            tally.check("busy", busy == 0, f"port {port} PORT_STATUS.busy reads 1 at {issue}, "
                        "after every port has run again and drained")
    tally.check("busy", clean_reads == scenario["num_ports"], f"{clean_reads} status reads "
                "after the chaos phase")
    print(f"status reads: {stopped_reads} while stopped, {clean_reads} after the drain")


def check_clean(tally, expected, matcher, scenario):
    """The clean phase leaves exactly as the model gives it: every copy required and whole."""
    clean = set(scenario["notes"]["clean"])
    copies = [copy for copy in expected.copies if copy.frame_id in clean]
    maps = {int(ident): value for ident, value in scenario["notes"]["maps"].items()}
    wanted = sum(bin(maps[ident]).count("1") for ident in clean)
    tally.check("clean", len(copies) == wanted, f"the model gives {len(copies)} copies of the "
                f"clean phase, the tables {wanted}")
    # The model's admission estimate may leave a copy optional, which the count of whole
    # copies below and the zero CNT_DROP_ADMISSION still hold to delivery
    loose = [copy for copy in copies if copy.stomp or copy.cut_ok]
    tally.check("clean", not loose, f"{len(loose)} copies of the clean phase are stomped or "
                f"cut by a stop in the model, such as frame {loose[0].frame_id if loose else None}")
    delivered = [copy for copy, frame in matcher.matched if copy.frame_id in clean
                 and not (frame.error or frame.broken)]
    fixed = sum(1 for copy in copies if copy.fixed_cycle is not None)
    tally.check("clean", len(delivered) == len(copies), f"{len(delivered)} of {len(copies)} "
                "copies of the clean phase left whole")
    print(f"clean phase: {len(delivered)} of {len(copies)} copies whole, {fixed} on a fixed "
          "cycle")


def fast_by_pins(copy, frame, scenario, windows, switches, changes, tails, queued):
    """True when a copy that left at its launch strobe may have been granted on the fast path
    by what the pins show: its ingress cuts through, both ports ran and were committed to the
    frame's speed, no earlier copy of its ingress to the egress still waited, and no earlier
    capture on the egress still had its /T/ to send at D - 2.
    The model's own idle estimate of an egress is kept conservative, so under this case's
    traffic it often takes a copy for buffered that the switch may send on the fast path."""
    initial = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}
    phase = scenario["pcs"][str(copy.egress)]["tx_phase"]
    launch = speed_rule.launch_strobe(copy, switches, phase, initial[copy.egress])
    if frame.cycle != launch or not scenario["notes"]["cut"][str(copy.ingress)]:
        return False
    decision = copy.decided
    for cycle in (decision - 2, decision - 1):
        if speed_rule.committed_speed(changes, copy.egress, cycle, initial) != copy.ingress_speed:
            return False
    ingress_speed = speed_rule.committed_speed(changes, copy.ingress, decision - 2, initial)
    if ingress_speed != copy.ingress_speed:
        return False
    for port, _, begin, end in windows:
        if port in (copy.ingress, copy.egress) and begin <= decision <= end:
            return False
    # A copy of the same ingress decided earlier and still waiting keeps the egress busy
    if any(decided < decision - 1 and departure > decision + 1
           for decided, departure in queued.get((copy.ingress, copy.egress), ())):
        return False
    # One cycle of slack for the decision cycle of a 10G lookup that waits for its pair
    return not any(other.cycle < decision and tail > decision - 1
                   for other, tail in tails.get(copy.egress, ()))


def check_prefill(tally, expected, log, matcher, scenario, windows):
    """No copy read from the buffer leaves before its prefill at the speed it leaves at can be
    in. A copy that leaves earlier must have been granted on the fast path, and must then
    have met the fast path's conditions as far as the pins show them."""
    switches = speed_rule.pattern_switches(log, "tx")
    changes = speed_rule.speed_changes(expected, log)
    initial = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}
    tails = {}
    for frame in log.tx:
        phase = scenario["pcs"][str(frame.port)]["tx_phase"]
        tails.setdefault(frame.port, []).append(
            (frame, speed_rule.tail_strobe(frame, switches, initial, phase)))
    queued = {}
    for copy, frame in matcher.matched:
        queued.setdefault((copy.ingress, copy.egress), []).append(
            (getattr(copy, "decided", frame.cycle), frame.cycle))
    checked = fast = 0
    for copy, frame in matcher.matched:
        if copy.fast or copy.ingress >= expected.num_ports:
            continue
        eof = log.rx_end.get(copy.frame_id, copy.sof_cycle)
        # A frame cut by its ingress's stop ends there, as bad
        eof = min([eof] + [begin for port, _, begin, _ in windows
                           if port == copy.ingress and copy.sof_cycle < begin <= eof])
        speed = speed_rule.speed_at(switches, frame.port, frame.cycle, initial[frame.port])
        bound = earliest_departure(copy, eof, speed)
        checked += 1
        if frame.cycle >= bound:
            tally.check("prefill", True)
            continue
        allowed = fast_by_pins(copy, frame, scenario, windows, switches, changes, tails, queued)
        fast += allowed
        tally.check("prefill", allowed, f"frame {copy.frame_id} {copy.ingress}->{copy.egress} "
                    f"at {SPEED_NAMES[speed]}: /S/ at {frame.cycle}, before {bound}, when its "
                    f"prefill can first be in (SOF {copy.sof_cycle}, end {eof}), and not at a "
                    "launch strobe that the fast path could take")
    print(f"copies read from the buffer held to their prefill: {checked}, of which {fast} left "
          "early at a launch strobe that the fast path could take")


def check_lowered(tally, log, matcher):
    """A copy stored because its egress was faster leaves before its frame's end only once the
    egress is committed down to its ingress speed."""
    for copy, frame in matcher.matched:
        after = getattr(copy, "cut_after", None)
        if after is not None and frame.cycle <= log.rx_end.get(copy.frame_id, copy.sof_cycle):
            tally.check("store-or-cut", frame.cycle >= after, f"frame {copy.frame_id} "
                        f"{copy.ingress}->{copy.egress} left at {frame.cycle}, before its "
                        f"end and before its egress was committed down at {after}")


def check(tally, expected, log, matcher, scenario):
    windows = [window for window in stop_windows(log, scenario["notes"]["stops"])
               if window[2] is not None]
    tally.check("stop", len(windows) == len(scenario["notes"]["stops"]),
                f"{len(windows)} of {len(scenario['notes']['stops'])} stops found on the bus")
    named = check_outcomes(tally, expected, log, matcher, scenario, windows)
    check_counter_set(tally, expected, log, matcher, scenario, named)
    check_status(tally, log, scenario, windows)
    check_clean(tally, expected, matcher, scenario)
    check_launch(tally, matcher)
    check_prefill(tally, expected, log, matcher, scenario, windows)
    check_lowered(tally, log, matcher)
    changes = speed_rule.speed_changes(expected, log)
    kinds = {}
    for copy, outcome in getattr(expected, "speed_outcomes", ()):
        kinds[copy.speed_kind] = kinds.get(copy.speed_kind, 0) + 1
    holds = sum(expected.speed_holds.values()) if hasattr(expected, "speed_holds") else 0
    print(f"speed changes: {len(changes)} in {len(scenario['notes']['commits'])} COMMITs, "
          f"copies by kind {dict(sorted(kinds.items()))}, held {holds}")
