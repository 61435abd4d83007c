"""A jumbo copy granted for a 10G egress that is raised to 25G before its /S/, read beside
two other streams and a full bypass of 65-byte frames from its 25G ingress.

Ingress 0 stores a 9,216-byte frame for 10G egress 1, then sends one 2,000-byte frame for
each of 10G egresses 2 and 3, which a multicast frame from 10G port 4 holds busy on the fast
path, and then 65-byte frames to idle 25G egresses 5 to 7. Egress 1 is raised to 25G soon
after its copy's grant, so the copy waits for its raised prefill. The holder's frame ends
about when that prefill is in, so the copy leaves at 25G while the ingress reads the other
two copies beside it and its bypass is full. A round sweeps the holder's end across the
copy's start, and the egresses go back to their first speeds and settings between rounds.
"""

from common import (COUNTERS, SPEED_10G, SPEED_25G, WIRE_EXTRA, configure, frame_cycles,
                    new_case, source, station, unicast_entries)
from model import packets
from model import registers as reg
from model import timebase as tb

INGRESS = 0
RAISED = 1
OTHERS = (2, 3)
HOLDER = 4
IDLE_EGRESSES = (5, 6, 7)
GROUP = 0xE1070701
JUMBO = 9216
# MTU of the ingress after the jumbo frame, so that the later frames reserve few pages and
# the other two copies last through the raised copy's drain
LATER_MTU = 2000
OTHER_SIZE = 2000
# Cycles from the jumbo frame's end to the COMMIT that raises its egress
RAISE_AFTER = 120
# End of the holder's frame at its ingress, from the jumbo frame's end, in each round, so that
# the other two copies start around the time the raised copy's prefill comes in
HOLD_ENDS = (940, 990, 1040, 1090, 1140)
BURST_CYCLES = 3000
ROUND_CYCLES = 9000
PATTERN_DELAY = 14
# Rounds in which the other two copies must leave while the raised copy is on the wire
OVERLAP_ROUNDS = 3


def commit_port(stimulus, port, config, cycle, mtu=None):
    stimulus.write(reg.port_reg(port, reg.PORT_CFG), config, cycle=cycle - 12)
    if mtu is not None:
        stimulus.write(reg.port_reg(port, reg.PORT_MTU), mtu, cycle=cycle - 8)
    stimulus.write(reg.COMMIT, 1, cycle=cycle)


def run_round(stimulus, base, hold_end, tag):
    start = base
    data = packets.test_frame(station(RAISED), source(INGRESS), JUMBO, tag)
    stimulus.frame(INGRESS, start, data, lane=0)
    tag += 1
    end = start + frame_cycles(JUMBO, SPEED_25G)

    # Later frames of the ingress cut through and reserve pages of the smaller MTU
    commit_port(stimulus, INGRESS, SPEED_25G | (1 << 1), start + 200, LATER_MTU)

    # The holder's frame keeps the other egresses busy on the fast path until hold_end
    hold_size = int((end + hold_end - start - 12) * tb.bytes_per_cycle(SPEED_10G)) - WIRE_EXTRA
    hold_size = min(JUMBO, hold_size)
    hold_at = end + hold_end - frame_cycles(hold_size, SPEED_10G)
    data = packets.multicast_frame(GROUP, source(HOLDER), hold_size, tag)
    stimulus.frame(HOLDER, hold_at, data, lane=0)
    tag += 1

    # The raised egress goes to 25G once the copy is granted at 10G
    change = end + RAISE_AFTER
    commit_port(stimulus, RAISED, SPEED_25G | (1 << 1), change)
    stimulus.change_speed(RAISED, SPEED_25G, change + PATTERN_DELAY)

    # One frame for each other egress, queued behind the holder, then 65-byte frames to
    # the idle egresses fill the bypass
    cycle = float(end + 4)
    for target in OTHERS:
        data = packets.test_frame(station(target), source(INGRESS), OTHER_SIZE, tag)
        stimulus.frame(INGRESS, int(cycle), data, lane=0)
        tag += 1
        cycle += (OTHER_SIZE + WIRE_EXTRA) / tb.bytes_per_cycle(SPEED_25G) + 1
    spacing = (65 + WIRE_EXTRA) / tb.bytes_per_cycle(SPEED_25G)
    index = 0
    while cycle < end + BURST_CYCLES:
        egress = IDLE_EGRESSES[index % len(IDLE_EGRESSES)]
        data = packets.test_frame(station(egress), source(INGRESS, 1), 65, tag)
        stimulus.frame(INGRESS, int(cycle), data, lane=0)
        index += 1
        tag += 1
        cycle += spacing

    # Back to the first settings once every copy has left
    back = base + ROUND_CYCLES - 300
    commit_port(stimulus, RAISED, SPEED_10G | (1 << 1), back)
    stimulus.change_speed(RAISED, SPEED_10G, back + PATTERN_DELAY)
    commit_port(stimulus, INGRESS, SPEED_25G, back + 40, JUMBO)
    return tag


def build(seed):
    speeds = {port: SPEED_25G for port in (INGRESS,) + IDLE_EGRESSES}
    speeds.update({port: SPEED_10G for port in (RAISED, HOLDER) + OTHERS})
    stimulus, rng = new_case("raised_prefill_jumbo", 8, seed, speeds)
    # The jumbo frame is stored whole, so its copy is read from a whole frame at its grant
    per_port = {INGRESS: {"mtu": JUMBO, "cut": 0}, HOLDER: {"mtu": JUMBO}}
    configure(stimulus, mtu=1518, per_port=per_port)
    unicast_entries(stimulus, (RAISED,) + OTHERS + IDLE_EGRESSES)
    stimulus.mc_insert(1, GROUP, sum(1 << port for port in OTHERS))
    # Every round runs, also past an underrun in an earlier one
    stimulus.notes["error_limit"] = 100
    stimulus.go()

    tag = 0
    base = 10
    for hold_end in HOLD_ENDS:
        tag = run_round(stimulus, base, hold_end, tag)
        base += ROUND_CYCLES

    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("speed_hold",), cycle=base)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each raised jumbo copy leaves whole on the 25G pattern of its round, and in most rounds
    the other two copies leave while it is on the wire, so their streams ran beside it."""
    raised = sorted((copy.sof_cycle, frame) for copy, frame in matcher.matched
                    if copy.egress == RAISED and copy.ingress == INGRESS
                    and len(copy.body) + 4 == JUMBO)
    others = sorted(frame.cycle for copy, frame in matcher.matched
                    if copy.egress in OTHERS and copy.ingress == INGRESS)
    tally.check("raised", len(raised) == len(HOLD_ENDS),
                f"{len(raised)} raised jumbo copies left, {len(HOLD_ENDS)} sent")
    wire = frame_cycles(JUMBO, SPEED_25G)
    overlapped = 0
    for sof, frame in raised:
        # The PCS model of the raised egress runs at 25G from the raise to the return
        fast_from = sof + frame_cycles(JUMBO, SPEED_25G) + RAISE_AFTER + PATTERN_DELAY
        fast_until = sof + ROUND_CYCLES - 300 + PATTERN_DELAY
        start = frame.cycle
        tally.check("raised", fast_from <= start and start + wire < fast_until
                    and not frame.error,
                    f"jumbo copy of SOF {sof} left at {start}, outside its 25G span "
                    f"{fast_from} to {fast_until}, or with an error ({frame.error})")
        beside = [cycle for cycle in others if start <= cycle < start + wire]
        print(f"  jumbo copy /S/ {start - sof} cycles after its SOF, other copies leaving "
              f"on its wire time at {[cycle - start for cycle in beside]}")
        if len(beside) == len(OTHERS):
            overlapped += 1
    tally.check("raised", overlapped >= OVERLAP_ROUNDS,
                f"the other copies left beside the raised copy in {overlapped} rounds")
