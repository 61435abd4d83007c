"""Frames to idle egresses behind a fast-path frame and a short frame of the same ingress."""

from common import configure, counter_reads, new_case, station
from model import packets
from model import registers as reg
from model import timebase as tb
from model.ethernet import fcs_ok, with_fcs
from model.stimulus import CLOSE_FOLLOW, RESET_CYCLES, START_INSIDE

PORTS = 4
MTU = 300
A_SIZES = range(64, 101)
B_SIZES = range(64, 201)
RUNT_LENGTHS = range(4, 61)
CUT_LENGTHS = range(8, 57, 8)
BUSY_LENGTH = 64
LANES = (0, 8)
# Start of the next frame: the first lane 0 or 8 after /T/ whatever the deficit ("close"), or
# the shortest gap of the deficit rule plus that many slots of 8 bytes
GAPS = ("close", 0, 1, 2, 3, 4)
# Slots past the first one at which A's egress is idle again, for a B sent there
EDGE_SLOTS = range(4)
# Where R is sent: the station behind A's egress, behind the port that neither A nor B uses,
# behind the ingress itself, or to an address in no table
TARGETS = ("busy", "third", "own", "unknown")
SAME_TARGETS = ("third", "own", "unknown")
UNKNOWN = packets.mac_bytes(packets.mac(0xBEEF, prefix=0x0A))
RUNS = 40
RUN_TRIPLES = range(3, 6)

# Set-up, the broadcasts that teach each station's address, then traffic, in absolute cycles
LEARN_START = 6000
LEARN_SPACING = 200
TRAFFIC_START = 9000
# Cycles from the end of one trial's last frame to the next trial's earliest /S/
SPACING = {tb.SPEED_25G: 60, tb.SPEED_10G: 120}
# Cycles after a copy read from the buffer is queued, or after a runt's fast-path launch, in
# which its egress is not used again, so the model's idea of that egress stays exact
QUEUED_BLOCK = {tb.SPEED_25G: 200, tb.SPEED_10G: 400}
RUNT_BLOCK = {tb.SPEED_25G: 40, tb.SPEED_10G: 80}
# Cycles from the end of traffic to the counter reads, from the reads to the speed COMMIT, and
# from it to the 10G traffic
SETTLE = 1500
READS_TO_COMMIT = 6000
COMMIT_TO_TRAFFIC = 2000
PORT_CFG_CUT_LEARN = (1 << 1) | (1 << 5)
FORWARD_NO_UNICAST_FLOOD = 0x24
TAIL_LANE = 13
IDLE_AFTER = 2


class Lanes:
    """Receive lanes of one port counted from a start cycle: index 16 n + lane is a lane of the
    n-th valid word at or after it."""

    def __init__(self, speed, phase, first):
        self.speed = speed
        self.phase = phase
        self.cycles = []
        self.next = first

    def cycle(self, index):
        word = index // 16
        while len(self.cycles) <= word:
            found = tb.first_strobe(self.next, self.speed, self.phase)
            self.cycles.append(found)
            self.next = found + 1
        return self.cycles[word]


def next_start(end, deficit, gap):
    """Index at which a frame starts after a frame whose /T/ is at index end."""
    first = end + 1 + (-(end + 1)) % 8
    if gap == "close":
        return first
    while first - end < 5 + deficit:
        first += 8
    return first + 8 * gap


def station_bytes(port):
    return packets.mac_bytes(station(port))


def decision(sof, speed, phase):
    return tb.strobe_after(sof, tb.DECISION_VALID[speed], speed, phase) + tb.DECISION_DELAY


def idle_after(launch, length, speed, phase):
    """First decision cycle that finds an egress idle behind a fast-path copy of length bytes,
    which starts in lane 8 of its launch strobe."""
    position = 16 + length
    tail = tb.strobe_after(launch, position // 16, speed, phase)
    if position % 16 >= TAIL_LANE:
        tail = tb.strobe_after(tail, 1, speed, phase)
    return tail + IDLE_AFTER


class Planner:
    """Places the frames of every trial on exact receive lanes, and follows when each egress
    is idle again."""

    def __init__(self, stimulus, rng):
        self.stimulus = stimulus
        self.rng = rng
        self.free_from = {port: 0 for port in range(PORTS)}
        self.trials = []
        self.tag = 0x1000
        self.used = {}
        self.clear_from = TRAFFIC_START

    def rx_phase(self, port):
        return self.stimulus.pcs[port]["rx_phase"]

    def tx_phase(self):
        return self.stimulus.pcs[0]["tx_phase"]

    def idle(self, egress, decided):
        return self.free_from[egress] <= decided

    def launch(self, sof, speed):
        return tb.first_strobe(sof + tb.L_LAUNCH[speed], speed, self.tx_phase())

    # Frame bytes
    def good(self, egress, ingress, size):
        self.tag += 1
        return with_fcs(packets.test_frame(station(egress), station(ingress), size, self.tag))

    def short(self, head, length, good_fcs, egress):
        """Bytes of a runt or cut frame. The checker pairs a stomped copy of a cut frame with a
        capture that holds its first bytes with at most one of them changed, so the bytes that
        leave of any two short frames to one station differ in at least two places. Where the
        address alone would repeat them, the frame takes an address that no station has."""
        for attempt in range(200):
            body = head + self.rng.randbytes(64)
            if attempt >= 100:
                # Any unicast first byte but that of the stations
                first = self.rng.choice([value for value in range(0, 256, 2) if value != 2])
                body = bytes([first]) + self.rng.randbytes(64)
            raw = bytearray(with_fcs(body[:length - 4]) if good_fcs else body[:length])
            if not good_fcs and fcs_ok(bytes(raw)):
                raw[-1] ^= 0x01
            if attempt >= 100 or egress is None:
                return bytes(raw)
            sent = bytes(raw[:-4])
            earlier = self.used.setdefault(egress, [])
            if all(sum(left != right for left, right in zip(sent, other)) >= 2
                   for other in earlier):
                earlier.append(sent)
                return bytes(raw)
        raise ValueError(f"no short frame of {length} bytes")

    # Placement
    def origin(self, ingress, speed, phase_index):
        """First cycle after the previous trial, with every egress idle, that is the given entry
        of the ingress's receive phases."""
        phases = [cycle for cycle in range(tb.PATTERN_PERIOD)
                  if tb.pattern_valid(cycle, speed, self.rx_phase(ingress))]
        wanted = phases[phase_index % len(phases)]
        cycle = max([self.clear_from] + list(self.free_from.values()))
        return cycle + (wanted - cycle) % tb.PATTERN_PERIOD

    @staticmethod
    def start_after(previous, deficit, gap):
        """Start index, mode and deficit after it of a frame behind the one placed last."""
        end = previous["end"]
        if gap == "inside":
            return end, "inside", deficit
        start = next_start(end, deficit, gap)
        if gap == "close":
            return start, "close", deficit
        return start, "slot", max(0, deficit + 12 - (start - end))

    @staticmethod
    def later(previous, start, deficit, slots=1):
        """The start some slots past the given one, at or past the deficit rule."""
        start = max(start + 8 * slots, next_start(previous["end"], deficit, 0))
        return start, "slot", max(0, deficit + 12 - (start - previous["end"]))

    def decided(self, lanes, ingress, speed, start):
        return decision(lanes.cycle(start), speed, self.rx_phase(ingress))

    def place(self, frames, lanes, role, port, start, mode, data, **extra):
        frame = {"role": role, "port": port, "start": start, "cycle": lanes.cycle(start),
                 "lane": start % 16, "mode": mode, "data": data, "length": len(data),
                 "end": start + 8 + len(data), "code_error": -1,
                 "gap": start - frames[-1]["end"] if frames else None}
        frame.update(extra)
        if frames and mode == "close":
            frames[-1]["code_error"] = CLOSE_FOLLOW
        frames.append(frame)
        return frame

    def fast(self, frame, egress, speed):
        """A frame's copy granted on the fast path, which keeps its egress busy until its /T/
        has left."""
        decided = decision(frame["cycle"], speed, self.rx_phase(frame["port"]))
        if not self.idle(egress, decided):
            raise ValueError(f"egress {egress} busy at the decision of a planned fast frame")
        launch = self.launch(frame["cycle"], speed)
        frame.update(egress=egress, decided=decided, launch=launch)
        self.free_from[egress] = idle_after(launch, frame["length"], speed, self.tx_phase())

    def short_copy(self, frame, egress, speed):
        """Keeps the egress of a short frame's copy out of use for as long as the copy may
        still be queued or leaving."""
        decided = decision(frame["cycle"], speed, self.rx_phase(frame["port"]))
        frame["egress"] = egress
        if self.idle(egress, decided):
            frame["path"] = "fast"
            self.free_from[egress] = self.launch(frame["cycle"], speed) + RUNT_BLOCK[speed]
        else:
            frame["path"] = "queued"
            self.free_from[egress] = max(self.free_from[egress],
                                         frame["cycle"] + QUEUED_BLOCK[speed])

    def fast_frame(self, frames, lanes, role, ingress, speed, placed, deficit, choices, sizes):
        """A frame that must take the fast path to one of the choices, at the placed start or
        at the first later slot that finds one of them idle."""
        start, mode, after = placed
        while True:
            idle = [port for port in choices
                    if self.idle(port, self.decided(lanes, ingress, speed, start))]
            if idle:
                break
            if not frames or mode == "inside":
                raise ValueError(f"no idle egress for frame {role} of the plan")
            start, mode, after = self.later(frames[-1], start, deficit)
        egress = self.rng.choice(idle)
        frame = self.place(frames, lanes, role, ingress, start, mode,
                           self.good(egress, ingress, self.rng.choice(sizes)))
        self.fast(frame, egress, speed)
        return frame, after

    def short_frame(self, frames, lanes, ingress, speed, placed, kind, target, length, busy,
                    third):
        """R: a runt, a frame cut by the next /S/, or a good frame to A's busy egress."""
        start, mode, after = placed
        egress = {"busy": busy, "third": third, "own": ingress}.get(target)
        if kind == "busy":
            data = self.good(busy, ingress, BUSY_LENGTH)
        else:
            # An address cut short could be completed into a station's by the receive side,
            # so a runt too short for a whole address takes one that no station shares
            head = UNKNOWN if egress is None or length < 6 else station_bytes(egress)
            good_fcs = kind == "runt" and length > 4 and self.rng.random() < 0.5
            data = self.short(head, length, good_fcs,
                              None if head == UNKNOWN or egress == ingress else egress)
            if egress is None or data[:6] != station_bytes(egress):
                target, egress = "unknown", None
        frame = self.place(frames, lanes, "R", ingress, start, mode, data, kind=kind,
                           target=target)
        if kind == "cut":
            frame["code_error"] = START_INSIDE
        if egress is not None and egress != ingress:
            self.short_copy(frame, egress, speed)
            if kind == "busy" and frame["path"] != "queued":
                raise ValueError("the good R found A's egress idle")
        return frame, after

    def triple(self, frames, lanes, ingress, speed, deficit, combo, length):
        """R and B behind the frame A placed last. Returns the deficit after B's start."""
        kind, variant, target, ar_gap, rb_gap, _ = combo
        a_frame = frames[-1]
        busy = a_frame["egress"]
        others = [port for port in range(PORTS) if port not in (ingress, busy)]
        third = self.rng.choice(others)

        # R
        choices = [busy] if variant == "same" else \
            [port for port in others if not (target == "third" and port == third)]
        if kind == "cut":
            # B cuts R, so R moves to a later slot until B finds an egress idle, and B to A's
            # egress goes rb_gap slots past the first slot that finds it idle
            start, mode, after = self.start_after(a_frame, deficit,
                                                  0 if variant == "same" else ar_gap)
            while not any(self.idle(port, self.decided(lanes, ingress, speed,
                                                       start + 8 + length))
                          for port in choices):
                start, mode, after = self.later(a_frame, start, deficit)
            if variant == "same" and rb_gap:
                start, mode, after = self.later(a_frame, start, deficit, rb_gap)
            placed = (start, mode, after)
        else:
            placed = self.start_after(a_frame, deficit, ar_gap)
            # A good R must find A's egress still busy, which at 10G ends the sweep of its gap
            # a slot or two early
            steps = list(GAPS[:GAPS.index(ar_gap) + 1])
            while kind == "busy" and self.idle(busy, self.decided(lanes, ingress, speed,
                                                                  placed[0])):
                steps.pop()
                placed = self.start_after(a_frame, deficit, steps[-1])
        r_frame, deficit = self.short_frame(frames, lanes, ingress, speed, placed, kind,
                                            target, length, busy, third)

        # B
        if kind == "cut":
            placed = self.start_after(r_frame, deficit, "inside")
        elif variant == "same":
            start, mode, after = self.start_after(r_frame, deficit, 0)
            while not self.idle(busy, self.decided(lanes, ingress, speed, start)):
                start, mode, after = self.later(r_frame, start, deficit)
            placed = self.later(r_frame, start, deficit, rb_gap) if rb_gap else \
                (start, mode, after)
        else:
            placed = self.start_after(r_frame, deficit, rb_gap)
        b_frame, deficit = self.fast_frame(frames, lanes, "B", ingress, speed, placed,
                                           deficit, choices, B_SIZES)
        b_frame.update(behind=kind, variant=variant)
        return deficit

    def single(self, ingress, speed, phase_index, combo, length):
        lane = combo[5]
        lanes = Lanes(speed, self.rx_phase(ingress), self.origin(ingress, speed, phase_index))
        frames = []
        choices = [port for port in range(PORTS) if port != ingress]
        self.fast_frame(frames, lanes, "A", ingress, speed, (lane, "slot", 0), 0, choices,
                        A_SIZES)
        self.triple(frames, lanes, ingress, speed, 0, combo, length)
        self.finish(frames, speed, "single", [combo])

    def run(self, ingress, speed, phase_index, count):
        """Triples back to back, each A behind the B before it."""
        lanes = Lanes(speed, self.rx_phase(ingress), self.origin(ingress, speed, phase_index))
        frames = []
        choices = [port for port in range(PORTS) if port != ingress]
        placed = (self.rng.choice(LANES), "slot", 0)
        deficit = 0
        combos = []
        for _ in range(count):
            _, deficit = self.fast_frame(frames, lanes, "A", ingress, speed, placed, deficit,
                                         choices, A_SIZES)
            kind = self.rng.choice(("runt", "runt", "cut", "busy"))
            variant = "same" if kind != "busy" and self.rng.random() < 0.25 else "other"
            if kind == "busy":
                target = "busy"
            else:
                target = self.rng.choice(SAME_TARGETS if variant == "same" else TARGETS)
            length = self.rng.choice(CUT_LENGTHS if kind == "cut" else RUNT_LENGTHS)
            combo = (kind, variant, target, self.rng.choice(GAPS),
                     self.rng.choice(EDGE_SLOTS if variant == "same" else GAPS), None)
            deficit = self.triple(frames, lanes, ingress, speed, deficit, combo,
                                  BUSY_LENGTH if kind == "busy" else length)
            combos.append(combo)
            placed = self.start_after(frames[-1], deficit, self.rng.choice(GAPS))
        self.finish(frames, speed, "run", combos)

    def finish(self, frames, speed, shape, combos):
        for frame in frames:
            lane = frame["lane"] if frame["mode"] == "slot" else -1
            frame["id"] = self.stimulus.frame(frame["port"], frame["cycle"] - RESET_CYCLES,
                                              frame["data"], lane=lane, fcs=False,
                                              code_error=frame["code_error"])
        ends = [frame.get("launch", frame["cycle"]) for frame in frames]
        self.clear_from = max(ends) + SPACING[speed]
        self.trials.append({
            "shape": shape, "speed": speed, "combos": combos,
            "frames": [{key: value for key, value in frame.items() if key != "data"}
                       for frame in frames],
        })


def combos():
    """Every kind of R with every gap before it and before B, and both lanes of A."""
    found = []
    for lane in LANES:
        for ar_gap in GAPS:
            for rb_gap in GAPS:
                found.append(("runt", "other", None, ar_gap, rb_gap, lane))
                found.append(("busy", "other", "busy", ar_gap, rb_gap, lane))
            for _ in CUT_LENGTHS:
                found.append(("cut", "other", None, ar_gap, "inside", lane))
            for slots in EDGE_SLOTS:
                found.append(("runt", "same", None, ar_gap, slots, lane))
        for slots in EDGE_SLOTS:
            for _ in CUT_LENGTHS:
                found.append(("cut", "same", None, None, slots, lane))
    return found


def section(planner, rng, speed):
    """Single trials over every combination, then runs, each ingress in turn."""
    trials = combos()
    rng.shuffle(trials)
    runts = list(RUNT_LENGTHS)
    cuts = list(CUT_LENGTHS)
    rng.shuffle(runts)
    rng.shuffle(cuts)
    targets = {"other": list(TARGETS), "same": list(SAME_TARGETS)}
    counts = {"runt": 0, "cut": 0, "other": 0, "same": 0}
    for index, combo in enumerate(trials):
        kind, variant, target, ar_gap, rb_gap, lane = combo
        if kind == "busy":
            length = BUSY_LENGTH
        elif kind == "cut":
            length = cuts[counts["cut"] % len(cuts)]
            counts["cut"] += 1
        else:
            length = runts[counts["runt"] % len(runts)]
            counts["runt"] += 1
        if target is None:
            choices = targets[variant]
            target = choices[counts[variant] % len(choices)]
            counts[variant] += 1
        combo = (kind, variant, target, ar_gap, rb_gap, lane)
        ingress = index % PORTS
        planner.single(ingress, speed, index // PORTS, combo, length)
    for index in range(RUNS):
        planner.run(index % PORTS, speed, rng.randrange(tb.PATTERN_PERIOD),
                    rng.choice(RUN_TRIPLES))


def read_all_counters(stimulus, cycle):
    stimulus.read_counters(range(PORTS + 1), reg.COUNTERS, cycle=cycle - RESET_CYCLES)


def build(seed):
    """Each trial sends three frames on one cut-through ingress: A, of 64 to 100 bytes, to an
    idle egress, then R, then B, of 64 to 200 bytes. R is a runt closed by /T/, a frame cut by
    B's /S/, or a good 64-byte frame to A's egress while A's copy still leaves. B goes to
    another idle egress, or to A's egress from the first slot at which the idle rule holds
    there. The gaps before R and B run from the first start lane after /T/ to four slots past
    the shortest gap of the deficit rule, over every receive phase of A's /S/ and both lanes,
    with every port at 25G and then at 10G, and runs of triples follow each other closely."""
    stimulus, rng = new_case("fastpath_after_runt", PORTS, seed)
    tx_phase = rng.randrange(tb.PATTERN_PERIOD)
    for port in range(PORTS):
        stimulus.set_speed(port, tb.SPEED_25G, rx_phase=rng.randrange(tb.PATTERN_PERIOD),
                           tx_phase=tx_phase)
    stimulus.notes["verdict_before_decision"] = True
    stimulus.notes["speed_rule"] = True
    # Runs on past a bound checker's report, so that every trial is seen
    stimulus.notes["error_limit"] = 1000
    configure(stimulus, mtu=MTU, per_port={port: {"learn": 1} for port in range(PORTS)})
    stimulus.write(reg.FORWARD_CTRL, FORWARD_NO_UNICAST_FLOOD)

    # Stations learned from broadcasts
    for port in range(PORTS):
        data = packets.test_frame("ff:ff:ff:ff:ff:ff", station(port), 64, port)
        stimulus.frame(port, LEARN_START + port * LEARN_SPACING - RESET_CYCLES, data, lane=0)

    planner = Planner(stimulus, rng)
    section(planner, rng, tb.SPEED_25G)
    first_reads = planner.clear_from + SETTLE
    read_all_counters(stimulus, first_reads)

    # Every port to 10G at a frame gap
    commit = first_reads + READS_TO_COMMIT
    for port in range(PORTS):
        stimulus.write(reg.port_reg(port, reg.PORT_CFG), tb.SPEED_10G | PORT_CFG_CUT_LEARN,
                       cycle=commit - 30 - RESET_CYCLES if port == 0 else 0)
        stimulus.change_speed_at_gap(port, tb.SPEED_10G, commit - RESET_CYCLES)
    stimulus.write(reg.COMMIT, 1, cycle=commit - RESET_CYCLES)
    planner.clear_from = commit + COMMIT_TO_TRAFFIC
    ten_start = planner.clear_from
    section(planner, rng, tb.SPEED_10G)
    second_reads = planner.clear_from + SETTLE
    read_all_counters(stimulus, second_reads)

    stimulus.notes["trials"] = planner.trials
    stimulus.notes["sections"] = {"first_reads": first_reads, "commit": commit,
                                  "ten_start": ten_start, "second_reads": second_reads}
    stimulus.notes["max_cycles"] = second_reads + 20000
    stimulus.drain = 3000
    return stimulus


# Counters by the frame length bins of the interface, from 64 bytes up
BINS = (("rx_64", 64, 64), ("rx_65_127", 65, 127), ("rx_128_255", 128, 255),
        ("rx_256_511", 256, 511), ("rx_512_1023", 512, 1023), ("rx_1024_1518", 1024, 1518),
        ("rx_1519_max", 1519, 10**6))
ERRORS = {"fcs": "drop_fcs", "runt": "drop_runt", "oversize": "drop_oversize",
          "code": "drop_code"}
ALWAYS_ZERO = ("drop_vlan", "drop_admission", "drop_cpu_limit", "drop_disabled", "drop_stopped")
SPEED_NAMES = {tb.SPEED_25G: "25G", tb.SPEED_10G: "10G"}


def check(tally, expected, log, matcher, scenario):
    """A and B of every trial left once each, whole, on their egresses at their launch strobes,
    every frame started where the plan put it, and every counter matches the model."""
    notes = scenario["notes"]
    sections = notes["sections"]
    captures = {}
    for frame in log.tx:
        captures.setdefault(bytes(frame.data[:-4]), []).append(frame)
    late = {}
    on_time = {}
    missed_ids = set()
    gaps = {}
    for trial in notes["trials"]:
        speed = SPEED_NAMES[trial["speed"]]
        for planned in trial["frames"]:
            ident = planned["id"]
            seen = log.rx.get(ident)
            tally.check("placement", seen == (planned["port"], planned["cycle"], planned["lane"]),
                        f"frame {ident} ({planned['role']}) started at (port, cycle, lane) "
                        f"{seen}, planned ({planned['port']}, {planned['cycle']}, "
                        f"{planned['lane']})")
            if planned["role"] == "R":
                gaps.setdefault((speed, planned["kind"], "before R"), set()).add(planned["gap"])
            if planned["role"] == "B" and planned["gap"] is not None:
                gaps.setdefault((speed, "B", planned["mode"]), set()).add(planned["gap"])
            if planned["role"] not in ("A", "B"):
                continue
            launch = planned["launch"]
            egress = planned["egress"]
            copies = [copy for copy in expected.results.get(ident, {}).get("copies", [])]
            tally.check("model-fast", len(copies) == 1 and copies[0].egress == egress
                        and copies[0].fast and copies[0].fixed_cycle == launch,
                        f"{speed} frame {ident} ({planned['role']}) to port {egress}: the model "
                        f"gives (egress, fast, cycle) "
                        f"{[(copy.egress, copy.fast, copy.fixed_cycle) for copy in copies]}, the "
                        f"interface's launch strobe is {launch}")
            body = bytes.fromhex(expected.frames[ident]["data"])[:-4]
            left = [(frame.port, frame.cycle, frame.lane, frame.error)
                    for frame in captures.get(body, [])]
            key = (speed, trial["shape"], planned["role"], planned.get("behind", ""),
                   planned.get("variant", ""))
            if left == [(egress, launch, 8, False)]:
                on_time[key] = on_time.get(key, 0) + 1
                tally.check("fast-" + planned["role"], True)
                continue
            late.setdefault(key, []).append((planned, left))
            missed_ids.add(ident)
            sof = planned["cycle"]
            position = trial["frames"].index(planned)
            behind = "; ".join(describe(frame, log)
                               for frame in trial["frames"][max(0, position - 2):position + 1])
            # A copy ahead on the same egress that left late keeps that egress busy, so this
            # frame's miss may follow from that one
            ahead = [frame["id"] for frame in trial["frames"][:position]
                     if frame.get("egress") == egress and frame["id"] in missed_ids]
            if ahead:
                behind += f" (its egress still sent frame {ahead[-1]}, which left late)"
            tally.check("fast-" + planned["role"], False,
                        f"{speed} on port {planned['port']}: {behind}. {planned['role']} left "
                        f"as (port, cycle, lane, stomped) {left}, expected ({egress}, {launch}, "
                        f"8, False), latency {[cycle - sof for _, cycle, _, _ in left]}")
    check_sections(tally, log, notes, sections)
    check_all_counters(tally, expected, log, matcher, scenario)
    for key in sorted(set(on_time) | set(late)):
        missed = late.get(key, [])
        delays = sorted(left[0][1] - planned["launch"] for planned, left in missed if left)
        name = " ".join(part for part in key if part)
        if key[3]:
            name += f" R, B to {'A' if key[4] == 'same' else 'another'}'s egress"
        print(f"{name}: {on_time.get(key, 0)} on their launch strobe, "
              f"{len(missed)} not" + (f", late by {delays[0]} to {delays[-1]} cycles"
                                      if delays else ""))
    for key, values in sorted(gaps.items()):
        print(f"{key[0]} gaps {key[2]} {key[1]}: {sorted(values)}")


def describe(frame, log):
    """One frame of a trial as the receive pins saw it."""
    kind = {"busy": "good", "runt": "runt", "cut": "cut"}.get(frame.get("kind"), "")
    text = (f"{frame['role']} {kind + ' ' if kind else ''}{frame['length']} bytes /S/ "
            f"{frame['cycle']} lane {frame['lane']}")
    if frame["gap"] is not None:
        text += f" after a {frame['gap']}-byte gap"
    if frame["role"] == "R":
        text += f" to {frame['target']} ({frame.get('egress', 'no egress')}), end "
        text += f"{log.rx_end.get(frame['id'])}"
    else:
        text += f" to port {frame['egress']}, D {frame['decided']}, launch {frame['launch']}"
    return text


def check_sections(tally, log, notes, sections):
    """Set-up done before the first frame, and the speed change between the two sections."""
    first = min(cycle for _, cycle, _ in log.rx.values()) if log.rx else 0
    commit_writes = [done for _, done, address, _, _ in log.writes if address == reg.COMMIT]
    setup = [done for _, done, _, _, _ in log.writes if done < sections["first_reads"]]
    tally.check("sections", setup and max(setup) < first,
                f"set-up writes until {max(setup, default=None)}, first /S/ at {first}")
    last_fast = max(frame["launch"] for trial in notes["trials"]
                    if trial["speed"] == tb.SPEED_25G
                    for frame in trial["frames"] if "launch" in frame)
    switches = [cycle for _, cycle, _ in log.pcs_speed["rx"] + log.pcs_speed["tx"]]
    tally.check("sections", len(switches) == 2 * PORTS and commit_writes
                and all(last_fast < cycle < sections["ten_start"] for cycle in switches),
                f"speed changes of the PCS models at {sorted(switches)}, 25G traffic until "
                f"{last_fast}, 10G traffic from {sections['ten_start']}")


def check_all_counters(tally, expected, log, matcher, scenario):
    """Every counter of every port over each section, as the change between two reads,
    against the model and the captures."""
    reads = list(counter_reads(log))
    batch = (PORTS + 1) * len(reg.COUNTERS)
    sections = scenario["notes"]["sections"]
    windows = ((0, sections["first_reads"]), (sections["first_reads"], sections["second_reads"]))
    tally.check("counter-reads", len(reads) == 2 * batch,
                f"{len(reads)} counter values read, {2 * batch} asked for")
    copies = {id(frame): copy for copy, frame in matcher.matched}
    before = {}
    changes = {}
    for index, (port, number, value) in enumerate(reads[:2 * batch]):
        first, last = windows[index // batch]
        name = reg.COUNTERS[number]
        change = value - before.get((port, name), 0)
        before[(port, name)] = value
        wanted = expected_counter(expected, log, copies, port, name, first, last)
        if isinstance(wanted, tuple):
            ok = wanted[0] <= change <= wanted[1]
        else:
            ok = change == wanted
        tally.check("counter-all", ok, f"port {port} {name} from cycle {first} to {last} "
                    f"counts {change}, expected {wanted}")
        changes[(first, port, name)] = change
    for first, _ in windows:
        for port in range(PORTS + 1):
            sent, cut, stored = (changes.get((first, port, name))
                                 for name in ("tx_frames", "tx_cut", "tx_stored"))
            tally.check("counter-all", None not in (sent, cut, stored) and cut + stored == sent,
                        f"port {port} from cycle {first}: {cut} cut and {stored} stored of "
                        f"{sent} frames sent")


def expected_counter(expected, log, copies, port, name, first, last):
    """Count of one counter over the frames and copies from cycle first to last, or its
    (least, most) where the interface leaves the path of a copy free."""
    received = [ident for ident, (rx_port, _, _) in log.rx.items()
                if rx_port == port and first <= log.rx_end.get(ident, last) < last]
    lengths = [len(expected.frames[ident]["data"]) // 2 for ident in received]
    results = [expected.results.get(ident, {}) for ident in received]
    sent = [frame for frame in log.tx if frame.port == port and first <= frame.cycle < last]
    delivered = [beats for beats in log.cpu_frames()
                 if len(beats) > 1 and first <= beats[-1][0] < last]
    cpu = port == PORTS
    if name == "rx_frames":
        return len(received)
    if name == "rx_bytes":
        return sum(lengths)
    for bin_name, low, high in BINS:
        if name == bin_name:
            return sum(1 for length in lengths if low <= length <= high)
    if name in ERRORS.values():
        return sum(1 for result in results if ERRORS.get(result.get("error")) == name)
    if name in ALWAYS_ZERO:
        return 0
    if name == "decision_stomp":
        return sum(result.get("decision_stomps") or 0 for result in results)
    if name == "speed_hold":
        return sum(result.get("speed_holds", 0) for result in results)
    if cpu:
        frames = len(delivered)
        return {"tx_frames": frames, "tx_stored": frames, "tx_cut": 0, "tx_stomped": 0,
                "tx_bytes": sum(((beats[0][1] >> 32) & 0x3FFF) + 4 for beats in delivered)}[name]
    if name == "tx_frames":
        return len(sent)
    if name == "tx_bytes":
        return sum(len(frame.data) for frame in sent)
    if name == "tx_stomped":
        return sum(1 for frame in sent if frame.error)
    # A copy granted on the fast path and a stomped copy read from the buffer were cut through,
    # and a good copy read from the buffer may have been read before its frame ended or after
    cut = sum(1 for frame in sent if id(frame) in copies
              and (copies[id(frame)].fast or frame.error))
    either = len(sent) - cut
    if name == "tx_cut":
        return (cut, cut + either)
    return (0, either)
