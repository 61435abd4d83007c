"""Broadcasts of a cut-through port that stops just after their fast-path decision.

Port 0 runs at 25G cut-through with PORT_MTU 600, ports 1 and 2 at 10G and port 3 at 25G. A
1,518-byte frame from port 2 to a static station on port 1 keeps egress 1 busy, and then port 0
receives a 500-byte broadcast. Its copy to idle egress 3 takes the fast path in the decision
cycle D, and its copy to egress 1 waits in the buffer. Port 0 is disabled or soft-reset so that
the stop is in force from D to D + 3, and it restarts 40 cycles later. From D + 1 on the frame
keeps its decision, so the fast-path copy leaves stomped and the queued copy is dropped at its
queue head and counted in CNT_DROP_DISABLED. A stop in D may go either way. Variants put two
short broadcasts ahead of the stopped one in the queue to egress 1, add a CPU copy that waits
behind a full CPU egress FIFO, or tag the frame with a VLAN that leaves port 0 out.
"""

from common import SPEED_10G, SPEED_25G, configure, counter_reads, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import RESET_CYCLES

INGRESS = 0
BUSY_EGRESS = 1
BLOCKER_PORT = 2
FAST_EGRESS = 3
MTU = 600
SIZE = 500
# A 9,216-byte frame would need 37 pages at admission, more than the 8 of a port in the 4-port
# build, so a 1,518-byte frame keeps egress 1 busy instead. The two frames queued ahead of the
# stopped one are short for the same reason, so that port 0 still has room for a 600-byte MTU.
SHORT = 200
BLOCKER = 1518
BROADCAST = "ff:ff:ff:ff:ff:ff"
VLAN = 30
CPU_VLAN = 31
OUTSIDE_VLAN = 32
STOPS = {"disable": 0x0, "soft reset": 0x3}
LANES = (0, 8)
# A stop written in cycle w is in force from w + 2
IN_FORCE = 2
RESTART_AFTER = 40
# Cycles count from the end of the block reset, so that the receive strobes are known
TRAFFIC_START = 20000
SPACING = 1000
# /S/ of the stopped frame after the blocker's, and of the two short frames ahead of it
STOPPED_AT = 80
BEHIND_AT = (40, 80, 140)
COUNT_AT = 650
# The CPU egress FIFO is filled while the CPU takes nothing: five 2,000-byte frames from port 3
# leave it 10 words, too few for any copy of port 0
FILLER_PORT = 3
FILLER_MTU = 2000
FILLER_FRAMES = 5
FILLER_SPACING = 750
FILLER_LEAD = 4000
CPU_GROUP = 0xE1000040
CPU_RELEASE = 500
CPU_COUNT_AT = 1400
CPU_SPACING = 1600
PORT0_COUNTERS = ("drop_disabled", "drop_code", "drop_vlan", "rx_frames")
PREFIX = 24
# Stop offsets from D, variants and how often each combination of lane and stop kind runs
PLAN = ((1, "plain", 2), (1, "behind", 1), (2, "plain", 1), (3, "plain", 1), (0, "plain", 1))
# These run once per stop kind with a random lane
SINGLES = ((1, "cpu"), (2, "cpu"), (1, "vlan"), (2, "behind"), (0, "vlan"), (0, "cpu"))
NEED_AFTER_ONE = 5


def trials(rng):
    planned = []
    for offset, variant, repeats in PLAN:
        for _ in range(repeats):
            planned += [(offset, variant, lane, kind) for lane in LANES for kind in STOPS]
    for offset, variant in SINGLES:
        planned += [(offset, variant, rng.choice(LANES), kind) for kind in STOPS]
    rng.shuffle(planned)
    return planned


def build(seed):
    speeds = {BUSY_EGRESS: SPEED_10G, BLOCKER_PORT: SPEED_10G}
    stimulus, rng = new_case("stop_after_fast_decision", 4, seed, speeds)
    phase = rng.randrange(tb.PATTERN_PERIOD)
    stimulus.set_speed(INGRESS, SPEED_25G, rx_phase=phase)
    stimulus.notes.update(stop_rule=True, strict_restart=True)
    configure(stimulus, per_port={INGRESS: {"mtu": MTU}, FILLER_PORT: {"mtu": FILLER_MTU}})
    cpu = stimulus.cpu_port_map()
    members = (1 << INGRESS) | (1 << BUSY_EGRESS) | (1 << FAST_EGRESS)
    stimulus.vlan_write(VLAN, members, 0)
    stimulus.vlan_write(CPU_VLAN, members | cpu, 0)
    stimulus.vlan_write(OUTSIDE_VLAN, members & ~(1 << INGRESS), 0)
    stimulus.uc_insert(1, packets.mac_bytes(station(BUSY_EGRESS)), BUSY_EGRESS)
    stimulus.mc_insert(1, CPU_GROUP, cpu)

    control = reg.port_reg(INGRESS, reg.PORT_CTRL)
    records = []
    tag = 0
    cycle = TRAFFIC_START
    for offset, variant, lane, kind in trials(rng):
        if variant == "cpu":
            cycle += FILLER_LEAD
            stimulus.cpu_ready(0, cycle=cycle - FILLER_LEAD - RESET_CYCLES)
            for index in range(FILLER_FRAMES):
                data = packets.multicast_frame(CPU_GROUP, source(FILLER_PORT), FILLER_MTU, tag)
                start = cycle - FILLER_LEAD + 100 + index * FILLER_SPACING
                stimulus.frame(FILLER_PORT, start - RESET_CYCLES, data, lane=0)
                tag += 1

        # Egress 1 busy from here for about 400 cycles
        data = packets.test_frame(station(BUSY_EGRESS), source(BLOCKER_PORT), BLOCKER, tag)
        blocker = stimulus.frame(BLOCKER_PORT, cycle - RESET_CYCLES, data, lane=0)
        tag += 1

        ahead = []
        starts = BEHIND_AT if variant == "behind" else (STOPPED_AT,)
        vid = {"cpu": CPU_VLAN, "vlan": OUTSIDE_VLAN}.get(variant, VLAN)
        for position, start in enumerate(starts):
            last = position == len(starts) - 1
            sof = tb.first_strobe(cycle + start, SPEED_25G, phase)
            data = packets.test_frame(BROADCAST, source(INGRESS), SIZE if last else SHORT, tag,
                                      vid=vid)
            ident = stimulus.frame(INGRESS, sof - RESET_CYCLES, data,
                                   lane=lane if last else 0)
            tag += 1
            if not last:
                ahead.append(ident)
                continue
            decided = tb.strobe_after(sof, tb.DECISION_VALID[SPEED_25G], SPEED_25G,
                                      phase) + tb.DECISION_DELAY
            written = decided + offset - IN_FORCE
            stimulus.write(control, STOPS[kind], cycle=written - RESET_CYCLES)
            stimulus.write(control, 0x1, cycle=written + RESTART_AFTER - RESET_CYCLES)

        count_at = COUNT_AT
        if variant == "cpu":
            stimulus.cpu_ready(100, cycle=cycle + CPU_RELEASE - RESET_CYCLES)
            count_at = CPU_COUNT_AT
        stimulus.read_counters([INGRESS], PORT0_COUNTERS, cycle=cycle + count_at - RESET_CYCLES)
        stimulus.read_counters([FAST_EGRESS], ("tx_stomped",))
        stimulus.read_counters([BUSY_EGRESS], ("tx_frames",))
        records.append({"offset": offset, "variant": variant, "lane": lane, "kind": kind,
                        "stopped": ident, "ahead": ahead, "blocker": blocker})
        cycle += CPU_SPACING if variant == "cpu" else SPACING
    stimulus.notes["trials"] = records
    stimulus.notes["max_cycles"] = cycle + 20000
    return stimulus


def counter_rises(log, count):
    """Rise of each counter over each trial, from the reads in their order."""
    values = [((port, reg.COUNTERS[number]), value) for port, number, value in counter_reads(log)]
    per_trial = len(PORT0_COUNTERS) + 2
    rises = []
    last = {}
    for index in range(count):
        group = values[index * per_trial:(index + 1) * per_trial]
        rise = {}
        for key, value in group:
            rise[key] = value - last.get(key, 0)
            last[key] = value
        rises.append(rise if len(group) == per_trial else None)
    return rises


def captures(log, expected):
    """{(frame, egress): [captures]}, the CPU delivery counted at the CPU port."""
    heads = {}
    for ident, frame in expected.frames.items():
        heads.setdefault(bytes.fromhex(frame["data"])[:PREFIX], []).append(ident)
    found = {}
    for frame in log.tx:
        for ident in heads.get(frame.data[:PREFIX], []):
            found.setdefault((ident, frame.port), []).append(frame)
    for beats in log.cpu_frames():
        if len(beats) < 2:
            continue
        data = b"".join(tdata.to_bytes(16, "little") for _, tdata, _, _ in beats[1:])
        for ident in heads.get(data[:PREFIX], []):
            found.setdefault((ident, expected.num_ports), []).append(beats[0][0])
    return found


def check(tally, expected, log, matcher, scenario):
    """Per trial, the stopped frame's stop offset from D as planned, every copy of port 0's
    frames sent or counted once in CNT_DROP_DISABLED, and CNT_DROP_CODE, CNT_DROP_VLAN, egress
    3's CNT_TX_STOMPED and what egress 1 sends as the interface gives them."""
    trials = scenario["notes"]["trials"]
    rises = counter_rises(log, len(trials))
    seen = captures(log, expected)
    cpu = expected.num_ports
    reached = {}
    for trial, rise in zip(trials, rises):
        ident = trial["stopped"]
        result = expected.results.get(ident, {})
        stop = result.get("stop")
        label = (f"frame {ident} ({trial['variant']}, lane {trial['lane']}, {trial['kind']}, "
                 f"planned D + {trial['offset']})")
        if rise is None:
            tally.check("counter", False, f"{label}: counters not read")
            continue
        if not stop or not stop["cut"]:
            tally.check("offset", False, f"{label}: no stop of port {INGRESS} while it arrived")
            continue
        offset = stop["cycle"] - stop["decided"]
        tally.check("offset", offset == trial["offset"],
                    f"{label}: stop in force from D + {offset}, D = {stop['decided']}")
        key = (offset, trial["variant"])
        reached.setdefault(key, set()).add((trial["lane"], trial["kind"]))
        reached.setdefault(("count", offset, trial["variant"]), set()).add(ident)

        # Copies of port 0's frames of the trial at the pins
        frames = trial["ahead"] + [ident]
        decided_copies = 0
        sent_queued = 0
        low = high = 0
        for frame in frames:
            frame_result = expected.results.get(frame, {})
            queued = frame_result.get("queued", {})
            decided_copies += len(queued)
            least, most = frame_result.get("disabled", (0, len(queued)))
            low += least
            high += most
            for egress in range(cpu + 1):
                out = seen.get((frame, egress), [])
                tally.check("once", len(out) <= 1, f"{label}: frame {frame} reached port "
                            f"{egress} {len(out)} times")
                if egress in queued:
                    sent_queued += bool(out)
                if egress == BUSY_EGRESS:
                    tally.check("egress-1", not out, f"{label}: frame {frame} left port "
                                f"{BUSY_EGRESS} at {[capture.cycle for capture in out]}, "
                                "though it was queued there at the stop")
            if frame != ident:
                good = [capture for capture in seen.get((frame, FAST_EGRESS), [])
                        if not capture.error]
                tally.check("fast", len(good) == 1,
                            f"{label}: frame {frame} ahead of the stop did not leave port "
                            f"{FAST_EGRESS} whole once")
        blocker = seen.get((trial["blocker"], BUSY_EGRESS), [])
        tally.check("egress-1", len(blocker) == 1 and not blocker[0].error,
                    f"{label}: blocker {trial['blocker']} left port {BUSY_EGRESS} "
                    f"{len(blocker)} times")
        tally.check("egress-1", rise[(BUSY_EGRESS, "tx_frames")] == 1,
                    f"{label}: port {BUSY_EGRESS} CNT_TX_FRAMES rose by "
                    f"{rise[(BUSY_EGRESS, 'tx_frames')]}, expected 1 for the blocker alone")
        tally.check("cpu", not seen.get((ident, cpu)), f"{label}: the cut frame reached the CPU")

        # The stopped frame's fast-path copy to egress 3
        stomped = [capture for capture in seen.get((ident, FAST_EGRESS), []) if capture.error]
        whole = [capture for capture in seen.get((ident, FAST_EGRESS), []) if not capture.error]
        fast_copy = any(copy.fast and copy.egress == FAST_EGRESS
                        for copy in result.get("copies", []))
        tally.check("fast", not whole, f"{label}: the cut frame left port {FAST_EGRESS} good")
        stomp_rise = rise[(FAST_EGRESS, "tx_stomped")]
        if stop["phase"] == "after":
            wanted = 1 if fast_copy else 0
            tally.check("fast", len(stomped) == wanted,
                        f"{label}: {len(stomped)} stomped copies on port {FAST_EGRESS}, "
                        f"expected {wanted}")
            tally.check("stomped", stomp_rise == wanted, f"{label}: port {FAST_EGRESS} "
                        f"CNT_TX_STOMPED rose by {stomp_rise}, expected {wanted}")
        else:
            tally.check("stomped", stomp_rise == len(stomped) and stomp_rise <= int(fast_copy),
                        f"{label}: port {FAST_EGRESS} CNT_TX_STOMPED rose by {stomp_rise} with "
                        f"{len(stomped)} stomped copies seen")

        # Drops of the trial's frames
        code = rise[(INGRESS, "drop_code")]
        tally.check("drop-code", code == 1, f"{label}: CNT_DROP_CODE rose by {code}, expected 1")
        frames_in = rise[(INGRESS, "rx_frames")]
        tally.check("rx-frames", frames_in == len(frames), f"{label}: CNT_RX_FRAMES rose by "
                    f"{frames_in}, expected {len(frames)}")
        vlan = rise[(INGRESS, "drop_vlan")]
        dropped_by_vlan = result.get("decision", {}).get("drop") == "vlan"
        if stop["phase"] == "after":
            wanted = int(dropped_by_vlan)
            tally.check("drop-vlan", vlan == wanted, f"{label}: CNT_DROP_VLAN rose by {vlan}, "
                        f"expected {wanted}")
        else:
            tally.check("drop-vlan", 0 <= vlan <= int(dropped_by_vlan),
                        f"{label}: CNT_DROP_VLAN rose by {vlan}, at most "
                        f"{int(dropped_by_vlan)} allowed")
        disabled = rise[(INGRESS, "drop_disabled")]
        detail = (f"{label}: CNT_DROP_DISABLED rose by {disabled}, {decided_copies} copies "
                  f"queued by the decisions, {sent_queued} of them sent, model bounds {low} to "
                  f"{high}")
        if stop["phase"] == "after":
            # Every queued copy is sent or counted once; a cut frame reaches the CPU never
            tally.check("drop-disabled", disabled == decided_copies - sent_queued, detail)
        else:
            tally.check("drop-disabled", disabled + sent_queued <= decided_copies, detail)
        tally.check("model-bounds", low <= disabled <= high,
                    f"{label}: CNT_DROP_DISABLED rose by {disabled}, outside the model's "
                    f"{low} to {high}")
        print(f"{label}: D + {offset}, CNT_DROP_DISABLED +{disabled}, CNT_DROP_CODE +{code}, "
              f"CNT_DROP_VLAN +{vlan}, port {FAST_EGRESS} CNT_TX_STOMPED +{stomp_rise}")

    # Every required stop was reached
    after_one = reached.get(("count", 1, "plain"), set())
    tally.check("exercised", len(after_one) >= NEED_AFTER_ONE,
                f"{len(after_one)} plain frames stopped from D + 1, {NEED_AFTER_ONE} needed")
    for lane in LANES:
        for kind in STOPS:
            tally.check("exercised", (lane, kind) in reached.get((1, "plain"), set()),
                        f"no plain frame in lane {lane} stopped by {kind} from D + 1")
    for key in ((0, "plain"), (2, "plain"), (3, "plain"), (1, "behind"), (2, "behind"),
                (1, "cpu"), (2, "cpu"), (0, "cpu"), (1, "vlan"), (0, "vlan")):
        tally.check("exercised", key in reached, f"no {key[1]} frame stopped from D + {key[0]}")
