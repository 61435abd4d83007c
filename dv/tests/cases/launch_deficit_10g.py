"""A 10G fast-path launch right after a frame that left the egress with a deficit of 7.

Two stored frames leave back to back so that the second one starts after the
shortest gap and the deficit becomes 7. A 64-byte frame from another ingress
then asks for the same egress on the fast path, with its SOF swept cycle by
cycle so that the stored frame's /T/ falls in every lane and strobe around
the launch strobe. Where that /T/ is in lanes 13 to 15 of the word taken at
the strobe before the launch strobe, a start in lane 8 of the launch word
would leave a gap of 9 to 11 bytes, under the 12 that the deficit needs.

A copy takes the fast path when the egress is idle at its decision cycle D,
three cycles after the first receive valid after cycle 0 at 10G, and after
the third at 25G (case launch_deficit_25g runs the same sweep there). The
egress is idle when the strobe that took the word holding the frame ahead's
/T/ was at D - 2 or earlier, or, for a /T/ in lanes 13 to 15, when the strobe
after it was. A copy that misses this is queued and never leaves on the
launch cycle. The fast-path ingresses are the even port of their pair, whose
other port is silent, so no table-copy wait moves D.
"""

from common import SPEED_10G, SPEED_25G, configure, new_case, source, station
from model import packets
from model import timebase as tb

# Stored ingress, fast-path ingress, egress
GROUPS = ((0, 2, 1), (4, 6, 5))
# Receive phases of the fast-path ingresses; the transmit strobes of one speed are aligned
RX_PHASE = {2: 5, 6: 17}
TX_PHASE = 3
DECISION_AFTER_VALID = 3
# Receive valid after cycle 0 that the decision waits for
DECISION_VALID = {SPEED_10G: 1, SPEED_25G: 3}
IDLE_BEFORE_DECISION = 2
# A first frame whose /T/ is in lane 3 or 11, so the shortest gap after it is 5 bytes
FIRST = 603
# Second frame lengths that put its /T/ in lanes 13 to 15 after a start in lane 8 or 0
SECOND = (77, 78, 79, 69, 70, 71)
OFFSETS = {SPEED_10G: range(300, 380), SPEED_25G: range(150, 210)}
TRIAL = {SPEED_10G: 560, SPEED_25G: 400}
NAMES = {SPEED_10G: "launch_deficit_10g", SPEED_25G: "launch_deficit_25g"}
LATENCY_LIMIT = 16
DEFICIT_MAX = 7


def build(seed, speed=SPEED_10G):
    speeds = {port: speed for port in range(8)}
    stimulus, rng = new_case(NAMES[speed], 8, seed, speeds)
    for port in range(8):
        stimulus.set_speed(port, speed, rx_phase=RX_PHASE.get(port, 0), tx_phase=TX_PHASE)
    per_port = {stored: {"cut": 0} for stored, _, _ in GROUPS}
    configure(stimulus, per_port=per_port)
    for _, _, egress in GROUPS:
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    trials = [(length, offset) for length in SECOND for offset in OFFSETS[speed]]
    fast = []
    tag = 0
    for stored, bypass, egress in GROUPS:
        cycle = 40
        rng.shuffle(trials)
        for length, offset in trials:
            for size in (FIRST, length):
                data = packets.test_frame(station(egress), source(stored), size, tag)
                stimulus.frame(stored, cycle, data, lane=0)
                tag += 1
            data = packets.test_frame(station(egress), source(bypass), 64, tag)
            fast.append(stimulus.frame(bypass, cycle + offset, data, lane=rng.choice((0, 8))))
            tag += 1
            cycle += TRIAL[speed]
    stimulus.notes["fast_frames"] = fast
    stimulus.notes["max_cycles"] = 400_000
    return stimulus


def strobes_after(cycle, count, speed, phase):
    for _ in range(count):
        cycle += 1
        while not tb.pattern_valid(cycle, speed, phase):
            cycle += 1
    return cycle


def check(tally, expected, log, matcher, scenario):
    """Each copy leaves on its launch cycle exactly when the egress was idle at its decision,
    and the sweep reached the deficit of 7 with the /T/ in lanes 13 to 15 before a launch."""
    tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    rx_phase = {int(port): pcs["rx_phase"] for port, pcs in scenario["pcs"].items()}
    sent = {}
    for copy, frame in matcher.matched:
        sent[copy.frame_id] = frame
    deficit_before = {}
    deficits = {}
    previous = {}
    for frame in log.tx:
        before = deficits.get(frame.port, 0)
        deficit_before[id(frame)] = (before, previous.get(frame.port))
        deficits[frame.port] = max(0, before + 12 - frame.gap)
        previous[frame.port] = frame
    outcomes = {"on time": 0, "late": 0, "queued": 0}
    reached = {"on time": 0, "late": 0, "queued": 0}
    for ident in scenario["notes"]["fast_frames"]:
        frame = sent.get(ident)
        if ident not in log.rx or frame is None:
            tally.check("launch", False, f"frame {ident} never left")
            continue
        ingress, sof, _ = log.rx[ident]
        phase = tx_phase[frame.port]
        speed = scenario["pcs"][str(ingress)]["speed"]
        launch = tb.first_strobe(sof + tb.L_LAUNCH[speed], speed, phase)
        latency = frame.cycle - sof
        kind = "on time" if frame.cycle == launch else ("late" if latency <= LATENCY_LIMIT
                                                       else "queued")
        outcomes[kind] += 1
        _, ahead = deficit_before[id(frame)]
        if ahead is None:
            tally.check("launch", False, f"frame {ident}: no frame ahead on port {frame.port}")
            continue
        end_position = ahead.lane + 8 + len(ahead.data)
        end_cycle = strobes_after(ahead.cycle, end_position // 16, speed, phase)
        settled = (strobes_after(end_cycle, 1, speed, phase) if end_position % 16 >= 13
                   else end_cycle)
        valid = tb.first_strobe(sof + 1, speed, rx_phase[ingress])
        valid = strobes_after(valid, DECISION_VALID[speed] - 1, speed, rx_phase[ingress])
        decision = valid + DECISION_AFTER_VALID
        # Every copy to the egress decided before this one must have left, not only the last
        waiting = [other for copy, other in matcher.matched if copy.egress == frame.port
                   and copy.sof_cycle < sof and other.cycle > frame.cycle]
        idle = settled <= decision - IDLE_BEFORE_DECISION and not waiting
        tally.check("launch", (kind == "on time") == idle,
                    f"frame {ident}: /S/ at {frame.cycle}, SOF {sof}, launch strobe {launch}, "
                    f"decision {decision}, frame ahead's /T/ at {end_cycle} in lane "
                    f"{end_position % 16}, so the egress was {'idle' if idle else 'busy'}")
        # Where the frame ahead ended just before the launch strobe, with the deficit at 7
        before_launch = launch - 1
        while not tb.pattern_valid(before_launch, speed, phase):
            before_launch -= 1
        ahead_deficit = deficit_before[id(ahead)][0]
        ahead_after = max(0, ahead_deficit + 12 - ahead.gap)
        if (end_cycle == before_launch and end_position % 16 >= 13
                and ahead_after == DEFICIT_MAX):
            reached[kind] += 1
    print(f"fast-path frames: {outcomes}; with the frame ahead ending in lanes 13 to 15 of the "
          f"word before the launch strobe at a deficit of 7: {reached}")
    tally.check("launch-reached", sum(reached.values()) > 0,
                "the sweep never put the frame ahead's /T/ in lanes 13 to 15 before a launch "
                "at a deficit of 7")
