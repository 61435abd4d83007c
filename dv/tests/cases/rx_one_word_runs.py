"""Runs of frames that each last one receive word or two, each followed by good frames.

Every port runs in cut-through, first at 25G and then at 10G. One port at a time receives a run
of 6 to 40 frames: runts of 4 to 16 bytes closed by /T/, with the next /S/ in the first lane 0
or 8 after it, and 64-byte frames cut after 0 or 8 bytes by the /S/ of the next frame, alone or
mixed. The run's last frame is followed at once by a good frame of 64 to 200 bytes, and up to
two more good frames follow at the shortest gaps, each to egresses that no other good frame of
the run uses, some multicast and some tagged. The three fixed runs of each speed come first:
ten 4-byte runts then a frame with /S/ in lane 8 (port 1 to port 3), and 14 cut frames to the
station behind port 3 ended by a good frame in lane 0 (port 2 to port 3, and port 3 to port 2).

After each run the ingress's counters are read. Every frame counts once in CNT_RX_FRAMES, each
runt in CNT_DROP_RUNT and each cut frame in CNT_DROP_CODE. Every good frame leaves every egress
of its map once, whole and good, and at the first strobe at or after cycle L of its /S/ when
the egress is idle in its decision cycle by the captures on that egress.
"""

from common import SPEED_10G, SPEED_25G, configure, counter_reads, new_case, source, station
from common import unicast_entries
from model import ethernet as eth
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import CLOSE_FOLLOW, START_INSIDE

PORTS = 4
MTU = 200
GOOD_SIZES = (64, 201)
RUN_FRAMES = (6, 41)
RUNT_LENGTHS = (4, 17)
CUT_SIZE = 64
# Bytes a lane-0 /S/ that ends a frame needs behind it in lanes 8 to 15, or it starts nothing
AFTER_LANE0_START = 8
# A DA shorter than six bytes is looked up with bytes the frame does not hold, so such a runt
# starts with a byte that no table entry starts with and misses whatever follows it
FULL_DA = 6
NO_ENTRY_BYTE = 0x0A
# Unknown unicast neither floods nor goes to the CPU, so that only the report's cut frames to a
# station have copies
FORWARD_NO_FLOOD = reg.GLOBAL_RESET[reg.FORWARD_CTRL] & ~0x3
VID_TAGGED = 7
RUNS = {SPEED_25G: 160, SPEED_10G: 60}
KINDS = ("runts", "cuts", "mixed")
# Cycles before a run's counters are read once its last frame has ended, and between runs
READ_AFTER = 120
SETTLE = 100
RUN_COUNTERS = ("rx_frames", "drop_runt", "drop_code", "drop_admission")
SPEED_NAMES = {SPEED_25G: "25G", SPEED_10G: "10G"}
# Decision cycle after the receive valid that completes the lookup's words
DECISION_VALID = {SPEED_25G: 3, SPEED_10G: 1}
DECISION_DELAY = 3
# Earliest decision of a 25G frame with /S/ in lane 8 of the word of its port's previous /T/
LANE8_AFTER_END = 8


def group_address(ports):
    return 0xE1000000 | sum(1 << port for port in ports)


def port_sets():
    """Every set of two or more ports, each with a group in the table."""
    return [tuple(port for port in range(PORTS) if mask >> port & 1)
            for mask in range(1 << PORTS) if bin(mask).count("1") >= 2]


def tables(stimulus):
    everyone = (1 << (PORTS + 1)) - 1
    stimulus.vlan_write(VID_TAGGED, everyone, 0)
    for vid in (1, VID_TAGGED):
        unicast_entries(stimulus, range(PORTS), vid)
        for ports in port_sets():
            stimulus.mc_insert(vid, group_address(ports), sum(1 << port for port in ports))


def word_frames(rng, kind, count, lane):
    """(kind, bytes, lane) of each frame of a run, "runt" closed by /T/ or "cut" by the next
    /S/. A lane-0 /S/ that ends a frame is followed by eight bytes of its own frame, and no word
    holds two /S/. The first frame holds a byte, as a frame of none would be looked up with the
    DA of the good frame before it."""
    frames = []
    inside = False
    for index in range(count):
        choice = kind if kind != "mixed" else rng.choice(("runts", "cuts"))
        if choice == "runts":
            shortest = AFTER_LANE0_START if inside and lane == 0 else RUNT_LENGTHS[0]
            length = rng.randrange(shortest, RUNT_LENGTHS[1])
            frames.append(("runt", length, lane))
            end = lane + 8 + length
            lane = (end // 8 + 1) * 8 % 16
            inside = False
        else:
            cut = rng.choice((0, 8)) if lane == 8 and index else 8
            frames.append(("cut", cut, lane))
            lane = (lane + 8 + cut) % 16
            inside = True
    return frames


def destination(rng, ingress):
    """DA of a run's frame, which sends it nowhere: the ingress's own station or an unknown
    address."""
    if rng.random() < 0.7:
        return station(ingress)
    return packets.mac(0x7000 + rng.randrange(0x100))


def word_frame_bytes(rng, ingress, kind, length, tag, address=None):
    address = address or destination(rng, ingress)
    if kind == "cut":
        return eth.with_fcs(packets.test_frame(address, source(ingress), CUT_SIZE, tag))[:length]
    head = packets.mac_bytes(address)
    if length < FULL_DA:
        head = bytes([NO_ENTRY_BYTE]) + head[1:]
    return (head + rng.randbytes(length))[:length]


def egress_sets(rng, ingress, count):
    """Disjoint egress sets of the good frames of a run."""
    others = [port for port in range(PORTS) if port != ingress]
    rng.shuffle(others)
    sizes = {1: [(1,), (2,), (3,)], 2: [(1, 1), (1, 2), (2, 1)], 3: [(1, 1, 1)]}[count]
    sets = []
    for size in rng.choice(sizes):
        sets.append(tuple(sorted(others[:size])))
        others = others[size:]
    return sets


def good_frame(rng, ingress, egresses, size, tag):
    """A unicast or multicast frame to exactly the egresses, untagged, tagged with VID 1 (which
    every egress untags) or with a VID whose egresses keep the tag."""
    vid = rng.choice((None, None, 1, VID_TAGGED))
    if len(egresses) == 1 and rng.random() < 0.75:
        return packets.test_frame(station(egresses[0]), source(ingress), size, tag, vid=vid)
    ports = tuple(sorted(egresses + ((ingress,) if len(egresses) == 1 else ())))
    return packets.multicast_frame(group_address(ports), source(ingress), size, tag, vid=vid)


def wire_cycles(frames, good_sizes, speed):
    """Cycles a run takes at its ingress, from its first /S/ to the last good frame's /T/."""
    words = sum((lane + 8 + length) // 16 + 1 for _, length, lane in frames) + 1
    words += sum(-(-(size + 8 + 19) // 16) for size in good_sizes)
    return -(-words * tb.PATTERN_PERIOD // tb.PATTERN_VALID[speed])


class Plan:
    def __init__(self, stimulus, rng):
        self.stimulus = stimulus
        self.rng = rng
        self.tag = 0
        self.runs = []

    def run(self, speed, ingress, cycle, kind, frames, sets, last_close=True, good_lane=-1,
            addresses=None, sizes=None):
        """Queue one run and the counter reads after it; returns the cycle of the next run."""
        stimulus, rng = self.stimulus, self.rng
        words = []
        for index, (frame_kind, length, lane) in enumerate(frames):
            last = index == len(frames) - 1
            if frame_kind == "cut":
                code_error = START_INSIDE
            else:
                code_error = CLOSE_FOLLOW if last_close or not last else -1
            address = addresses[index] if addresses else None
            data = word_frame_bytes(rng, ingress, frame_kind, length, self.tag, address)
            words.append(stimulus.frame(ingress, cycle, data, lane=lane if not index else -1,
                                        fcs=False, code_error=code_error))
            self.tag += 1
        goods = []
        sizes = sizes or [rng.randrange(*GOOD_SIZES) for _ in sets]
        for index, (egresses, size) in enumerate(zip(sets, sizes)):
            data = good_frame(rng, ingress, egresses, size, self.tag)
            lane = good_lane if not index else -1
            goods.append((stimulus.frame(ingress, cycle, data, lane=lane), list(egresses)))
            self.tag += 1
        read = cycle + wire_cycles(frames, sizes, speed) + READ_AFTER
        stimulus.read_counters([ingress], RUN_COUNTERS, cycle=read)
        self.runs.append({"speed": speed, "ingress": ingress, "kind": kind,
                          "words": [(ident, frame_kind) for ident, (frame_kind, _, _)
                                    in zip(words, frames)],
                          "goods": goods})
        return read + SETTLE

    def fixed_runs(self, speed, cycle):
        """The report's three runs: 4-byte runts, then 14 cut frames twice."""
        runts = [("runt", 4, 0)] * 10
        cycle = self.run(speed, 1, cycle, "fixed runts", runts, [(3,)], last_close=False,
                         good_lane=8, sizes=[74])
        for ingress, egress, size in ((2, 3, 85), (3, 2, 72)):
            turn = self.rng.randrange(14)
            cuts = [("cut", 8, 8)] * turn + [("cut", 0, 8)] + [("cut", 8, 0)] * (13 - turn)
            cycle = self.run(speed, ingress, cycle, "fixed cuts", cuts, [(egress,)],
                             addresses=[station(3)] * 14, sizes=[size])
        return cycle

    def random_runs(self, speed, cycle, count):
        for index in range(count):
            ingress = index % PORTS
            kind = self.rng.choice(KINDS)
            length = self.rng.randrange(*RUN_FRAMES)
            frames = word_frames(self.rng, kind, length, self.rng.choice((0, 8)))
            sets = egress_sets(self.rng, ingress, self.rng.randrange(1, 4))
            cycle = self.run(speed, ingress, cycle, kind, frames, sets,
                             last_close=self.rng.random() < 0.75)
        return cycle


def build(seed):
    stimulus, rng = new_case("rx_one_word_runs", 4, seed)
    for port in range(PORTS):
        stimulus.set_speed(port, SPEED_25G, rx_phase=rng.randrange(tb.PATTERN_PERIOD))
    # A run's frames end before their decision, so their copies may be dropped or stomped
    stimulus.notes["verdict_before_decision"] = True
    stimulus.notes["idle_from_wire"] = True
    # Runs on past a bound checker's report, so that every run is seen
    stimulus.notes["error_limit"] = 1000
    configure(stimulus, mtu=MTU)
    stimulus.write(reg.FORWARD_CTRL, FORWARD_NO_FLOOD)
    tables(stimulus)
    stimulus.go()

    plan = Plan(stimulus, rng)
    for speed in (SPEED_25G, SPEED_10G):
        if speed == SPEED_10G:
            # PORT_CFG is written directly, as port_config() would also set the speed the
            # PCS models start with
            for port in range(PORTS):
                stimulus.write(reg.port_reg(port, reg.PORT_CFG), SPEED_10G | (1 << 1))
                stimulus.change_speed_at_gap(port, SPEED_10G, 0)
            stimulus.commit()
            stimulus.go()
        cycle = plan.fixed_runs(speed, 200)
        plan.random_runs(speed, cycle, RUNS[speed])
    stimulus.notes["runs"] = plan.runs
    stimulus.drain = 1000
    return stimulus


def decision_cycle(log, scenario, ident):
    """Decision cycle that the interface's table gives a frame of a run."""
    port, sof, lane = log.rx[ident]
    pcs = scenario["pcs"][str(port)]
    speed = port_speed(log, port, sof, pcs)
    decided = tb.strobe_after(sof, DECISION_VALID[speed], speed, pcs["rx_phase"]) + DECISION_DELAY
    previous = ident - 1
    if (speed == SPEED_25G and lane == 8 and previous in log.rx_end
            and log.rx_end[previous] == sof and log.rx.get(previous, (None,))[0] == port
            and scenario["frames"][previous]["code_error"] != START_INSIDE):
        decided = max(decided, sof + LANE8_AFTER_END)
    return decided, speed


def port_speed(log, port, cycle, pcs):
    speed = pcs["speed"]
    for changed, value in [(when, value) for changed_port, when, value in log.pcs_speed["rx"]
                           if changed_port == port]:
        if changed <= cycle:
            speed = value
    return speed


def tail_taken(frame, speed, phase):
    """Strobe that counts for the idle rule: the one taking /T/, or the next when /T/ is in
    lanes 13 to 15."""
    position = frame.lane + 8 + len(frame.data)
    cycle = tb.strobe_after(frame.cycle, position // 16, speed, phase)
    if position % 16 >= 13:
        cycle = tb.strobe_after(cycle, 1, speed, phase)
    return cycle


def check(tally, expected, log, matcher, scenario):
    """Counts per run, and each good frame whole on every egress of its map, at its launch
    cycle where the egress was idle."""
    runs = scenario["notes"]["runs"]
    sent_by = {(copy.frame_id, copy.egress): frame for copy, frame in matcher.matched}
    tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    reads = list(counter_reads(log))
    totals = {}
    last = {}
    position = 0
    for index, run in enumerate(runs):
        ingress, speed = run["ingress"], run["speed"]
        name = SPEED_NAMES[speed]
        stats = totals.setdefault(name, {"runs": 0, "frames": 0, "counted": 0, "runts": 0,
                                         "runts_counted": 0, "cuts": 0, "cuts_counted": 0,
                                         "goods": 0, "copies": 0, "whole": 0, "idle": 0,
                                         "on_time": 0, "admission": 0})
        stats["runs"] += 1
        runts = sum(1 for _, kind in run["words"] if kind == "runt")
        cuts = len(run["words"]) - runts
        frames = len(run["words"]) + len(run["goods"])
        values = {}
        for number in RUN_COUNTERS:
            if position >= len(reads):
                break
            port, counter, value = reads[position]
            position += 1
            if port == ingress and reg.COUNTERS[counter] == number:
                values[number] = value
        first = run["words"][0][0]
        sof = log.rx.get(first, (None, None, None))[1]
        where = f"{name} run {index} ({run['kind']}, {len(run['words'])} frames from {first}) " \
                f"on port {ingress} from /S/ {sof}"
        if len(values) != len(RUN_COUNTERS):
            tally.check("run-count", False, f"{where}: counters not read after the run")
            continue
        before = {number: last.get((ingress, number), 0) for number in RUN_COUNTERS}
        for number in RUN_COUNTERS:
            last[(ingress, number)] = values[number]
        delta = {number: values[number] - before[number] for number in RUN_COUNTERS}
        stats["frames"] += frames
        stats["counted"] += delta["rx_frames"]
        stats["runts"] += runts
        stats["runts_counted"] += delta["drop_runt"]
        stats["cuts"] += cuts
        stats["cuts_counted"] += delta["drop_code"]
        stats["admission"] += delta["drop_admission"]
        tally.check("run-count", delta["rx_frames"] == frames and delta["drop_runt"] == runts
                    and delta["drop_code"] == cuts,
                    f"{where}: CNT_RX_FRAMES +{delta['rx_frames']} for {frames} frames, "
                    f"CNT_DROP_RUNT +{delta['drop_runt']} for {runts} runts, CNT_DROP_CODE "
                    f"+{delta['drop_code']} for {cuts} cut frames, CNT_DROP_ADMISSION "
                    f"+{delta['drop_admission']}")

        for ident, egresses in run["goods"]:
            stats["goods"] += 1
            if ident not in log.rx:
                tally.check("good", False, f"{where}: good frame {ident} was never sent")
                continue
            _, good_sof, good_lane = log.rx[ident]
            decided, speed = decision_cycle(log, scenario, ident)
            for egress in egresses:
                stats["copies"] += 1
                frame = sent_by.get((ident, egress))
                launch = tb.first_strobe(good_sof + tb.L_LAUNCH[speed], speed, tx_phase[egress])
                seen = [(other.cycle, len(other.data), "stomped" if other.error else "good")
                        for other in log.tx if other.port == egress
                        and good_sof <= other.cycle <= launch + 200]
                if not tally.check("good", frame is not None,
                                   f"{where}: good frame {ident} (/S/ {good_sof} lane "
                                   f"{good_lane}, D {decided}) never left port {egress} whole; "
                                   f"captures there from its /S/ on (cycle, bytes, end): "
                                   f"{seen[:6]}"):
                    continue
                stats["whole"] += 1
                # Every capture on the egress before the launch cycle is a copy of an earlier
                # frame. The stomped copies of frames without bytes are all alike, so they are
                # judged by cycle, not by the frame the matcher gave them. No copy of an earlier
                # frame can leave after the launch cycle, as the run's bad frames are never read
                # from the buffer and the other good frames of the run go to other egresses.
                busy = [other.cycle for other in log.tx
                        if other.port == egress and other is not frame and other.cycle < launch
                        and tail_taken(other, speed, tx_phase[egress]) > decided - 2]
                if busy:
                    continue
                stats["idle"] += 1
                on_time = tally.check(
                    "launch", frame.cycle == launch,
                    f"{where}: good frame {ident} (/S/ {good_sof} lane {good_lane}, D {decided}) "
                    f"to idle port {egress} left at {frame.cycle}, launch cycle {launch}")
                tally.check("latency", frame.cycle - good_sof <= 16,
                            f"{where}: good frame {ident} to port {egress} latency "
                            f"{frame.cycle - good_sof} cycles")
                stats["on_time"] += on_time

    for name, stats in totals.items():
        print(f"{name}: {stats['runs']} runs, {stats['counted']} of {stats['frames']} frames "
              f"counted in CNT_RX_FRAMES, {stats['runts_counted']} of {stats['runts']} runts in "
              f"CNT_DROP_RUNT, {stats['cuts_counted']} of {stats['cuts']} cut frames in "
              f"CNT_DROP_CODE, CNT_DROP_ADMISSION +{stats['admission']}; {stats['whole']} of "
              f"{stats['copies']} good copies whole ({stats['goods']} good frames), "
              f"{stats['on_time']} of the {stats['idle']} to idle egresses at their launch "
              f"cycle")
    tally.check("exercised", all(stats["idle"] for stats in totals.values()) and len(totals) == 2,
                "a speed had no good copy to an idle egress")
