"""A unicast frame to an egress for which a multicast copy of its own ingress is still queued."""

from common import COUNTERS, SPEED_25G, configure, copy_departures, frame_cycles, new_case
from common import source, station, tx_timing
from fastpath_meets_queued import decision_cycle
from model import packets
from model import speed as speed_rule
from model import timebase as tb
from speed_sweep import earliest_departure

INGRESS = 0
# Jumbo feeder of the head's egress, and the source of the frame that holds the idle egress
FEEDER = 1
BLOCKER = 2
HEAD_EGRESS = 5
EGRESS = 6
GROUP_HEAD = 0xE1050505
GROUP_IDLE = 0xE1060606
JUMBO = 9216
BLOCKER_SIZE = 1518
# The blocker's /T/ on egress 6 lands near the decisions of B and C. Its launch and wire time
# put the tail about this many cycles after its SOF at 25G.
BLOCKER_TAIL = 15 + frame_cycles(BLOCKER_SIZE, SPEED_25G)
OFFSETS = range(-12, 34, 2)
ROUND_CYCLES = 1700
MIN_IDLE_ROUNDS = 3


def build(seed):
    stimulus, rng = new_case("fastpath_queued_other_class", 8, seed)
    configure(stimulus, per_port={FEEDER: {"mtu": JUMBO}})
    stimulus.mc_insert(1, GROUP_HEAD, 1 << HEAD_EGRESS)
    stimulus.mc_insert(1, GROUP_IDLE, 1 << EGRESS)
    for port in (HEAD_EGRESS, EGRESS):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag = 0
    cycle = 40
    rounds = []
    for offset in OFFSETS:
        # Egress 5 busy with a jumbo frame for the whole round
        data = packets.test_frame(station(HEAD_EGRESS), source(FEEDER), JUMBO, tag)
        stimulus.frame(FEEDER, cycle, data, lane=rng.choice((0, 8)))
        tag += 1

        # A heads ingress 0's multicast queue behind the jumbo frame
        start = cycle + 100
        data = packets.multicast_frame(GROUP_HEAD, source(INGRESS), 64, tag)
        head = stimulus.frame(INGRESS, start, data, lane=rng.choice((0, 8)))
        tag += 1

        # Blocker's /T/ swept across the decisions of B and C, so that in some rounds B
        # queues behind A and egress 6 is otherwise idle for C
        start = cycle + 400
        blocker_start = start - BLOCKER_TAIL + offset
        data = packets.test_frame(station(EGRESS), source(BLOCKER), BLOCKER_SIZE, tag)
        blocker = stimulus.frame(BLOCKER, blocker_start, data, lane=rng.choice((0, 8)))
        tag += 1
        data = packets.multicast_frame(GROUP_IDLE, source(INGRESS), 64, tag)
        queued = stimulus.frame(INGRESS, start, data, lane=rng.choice((0, 8)))
        tag += 1

        # C to egress 6 right behind B, once the blocker may have gone
        start += frame_cycles(64, SPEED_25G) + rng.randrange(0, 4)
        data = packets.test_frame(station(EGRESS), source(INGRESS), 1518, tag)
        unicast = stimulus.frame(INGRESS, start, data, lane=rng.choice((0, 8)))
        tag += 1
        rounds.append((head, blocker, queued, unicast))
        cycle += ROUND_CYCLES + rng.randrange(tb.PATTERN_PERIOD)
    stimulus.notes["rounds"] = rounds
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 2000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """While B's queued copy to egress 6 has not gone by D - 2 of C, C is read from the buffer."""
    departures = copy_departures(matcher)
    pcs, switches, initial, phase = tx_timing(log, scenario, EGRESS)
    held = idle_otherwise = 0
    for head, blocker, queued, unicast in scenario["notes"]["rounds"]:
        keys = [(head, HEAD_EGRESS), (blocker, EGRESS), (queued, EGRESS), (unicast, EGRESS)]
        if any(key not in departures for key in keys):
            tally.check("queued-other-class", False,
                        f"round of frames {head} to {unicast}: not every copy was delivered")
            continue
        copy, frame = departures[(unicast, EGRESS)]
        decided = decision_cycle(copy.sof_cycle, SPEED_25G, pcs[INGRESS]["rx_phase"])
        launch = tb.first_strobe(copy.sof_cycle + tb.L_LAUNCH[SPEED_25G], SPEED_25G, phase)
        blocker_tail = speed_rule.tail_strobe(departures[(blocker, EGRESS)][1], switches,
                                              initial, phase)
        queued_copy, queued_frame = departures[(queued, EGRESS)]
        queued_launch = tb.first_strobe(queued_copy.sof_cycle + tb.L_LAUNCH[SPEED_25G],
                                        SPEED_25G, phase)
        queued_tail = speed_rule.tail_strobe(queued_frame, switches, initial, phase)
        went_fast = frame.cycle == launch
        print(f"C {unicast}: D {decided}, blocker tail {blocker_tail}, B {queued} /S/ "
              f"{queued_frame.cycle} tail {queued_tail}, C /S/ {frame.cycle} launch {launch}, "
              f"model fast {copy.fast}")
        if queued_tail <= decided - 2:
            continue

        # B decided earlier and not yet gone keeps egress 6 busy for C
        held += 1
        idle_otherwise += queued_frame.cycle != queued_launch and blocker_tail <= decided - 2
        tally.check("model-not-fast", not copy.fast,
                    f"frame {unicast}: the model grants the fast path while multicast frame "
                    f"{queued} to egress {EGRESS} is still queued")
        eof = log.rx_end.get(unicast, copy.sof_cycle)
        bound = earliest_departure(copy, eof, SPEED_25G)
        tally.check("queued-other-class", not went_fast and frame.cycle >= bound,
                    f"unicast frame {unicast} (SOF {copy.sof_cycle}, D {decided}) left egress "
                    f"{EGRESS} at {frame.cycle} (launch strobe {launch}, prefill bound {bound}) "
                    f"while multicast frame {queued} of the same ingress, decided earlier, was "
                    f"still queued (left at {queued_frame.cycle}); blocker tail {blocker_tail}")
    print(f"rounds with B not gone by D - 2 of C: {held}, of which B was queued and egress "
          f"{EGRESS} otherwise idle: {idle_otherwise}")
    tally.check("coverage", idle_otherwise >= MIN_IDLE_ROUNDS,
                f"only {idle_otherwise} rounds had B queued on an otherwise idle egress")
