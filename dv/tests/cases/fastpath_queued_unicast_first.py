"""A multicast frame to an egress for which a unicast copy of its own ingress is still queued.

This is the other direction of fastpath_queued_other_class. Ingress 0 sends unicast frame B to
egress 6 while a 1,518-byte frame from ingress 4 keeps egress 6 busy, so B is queued, then
multicast frame C to a group on egress 6. B waits in one of two places:

* in its unicast queue, with CUT_WORDS at its maximum so that the 1,518-byte B is eligible only
  once whole, and C follows B after 0 to 114 cycles.
* in the multicast queue, behind a flooded frame A of the same VLAN whose copy to egress 5 waits
  for a jumbo frame from ingress 7, and C is sent at a swept offset.

While B, decided before C, has not had its /T/ taken by D - 2 of C, egress 6 is busy for C and C
must be read from the buffer.
"""

from common import COUNTERS, configure, copy_departures, frame_cycles, new_case, source
from common import station, tx_timing
from fastpath_meets_queued import decision_cycle
from model import packets
from model import registers as reg
from model import speed as speed_rule
from model import timebase as tb
from speed_sweep import earliest_departure

INGRESS = 0
EGRESS = 6
FLOOD_EGRESS = 5
BLOCKER = 4
FEEDER = 7
VID = 100
GROUP = 0xE1060606
GROUP_TAGGED = 0xE1060607
JUMBO = 9216
LONG = 1518
SHORT = 64
# Unknown unicast address that floods VLAN 100
UNKNOWN = packets.mac(0x9999)
# Cycles from B's end to C's SOF in the unicast-queue rounds, and C's offset in the
# multicast-queue rounds
QUEUE_DELAYS = range(0, 120, 6)
FLOOD_OFFSETS = range(-40, 200, 12)
MIN_IDLE_ROUNDS = 3


def build(seed):
    stimulus, rng = new_case("fastpath_queued_unicast_first", 8, seed)
    stimulus.notes["idle_from_wire"] = True
    configure(stimulus, per_port={FEEDER: {"mtu": JUMBO}})
    stimulus.write(reg.CUT_WORDS, 0x3FF)
    stimulus.vlan_write(VID, (1 << INGRESS) | (1 << FLOOD_EGRESS) | (1 << EGRESS), 0)
    stimulus.uc_insert(1, packets.mac_bytes(station(EGRESS)), EGRESS)
    stimulus.uc_insert(1, packets.mac_bytes(station(FLOOD_EGRESS)), FLOOD_EGRESS)
    stimulus.uc_insert(VID, packets.mac_bytes(station(EGRESS)), EGRESS)
    stimulus.mc_insert(1, GROUP, 1 << EGRESS)
    stimulus.mc_insert(VID, GROUP_TAGGED, 1 << EGRESS)
    stimulus.go()

    tag = 0
    cycle = 100
    rounds = []
    for delay in QUEUE_DELAYS:
        # B in its unicast queue, eligible only once whole
        data = packets.test_frame(station(EGRESS), source(BLOCKER), LONG, tag)
        blocker = stimulus.frame(BLOCKER, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        data = packets.test_frame(station(EGRESS), source(INGRESS), LONG, tag)
        queued = stimulus.frame(INGRESS, cycle + 60, data, lane=rng.choice((0, 8)))
        tag += 1
        data = packets.multicast_frame(GROUP, source(INGRESS), SHORT, tag)
        multicast = stimulus.frame(INGRESS, cycle + 60 + frame_cycles(LONG, tb.SPEED_25G) + delay,
                                   data, lane=-1 if delay == 0 else rng.choice((0, 8)))
        tag += 1
        rounds.append(("unicast queue", None, blocker, queued, multicast))
        cycle += 700 + rng.randrange(tb.PATTERN_PERIOD)

    for offset in FLOOD_OFFSETS:
        # Egress 5 busy for the whole round, so the flood heads the multicast queue
        data = packets.test_frame(station(FLOOD_EGRESS), source(FEEDER), JUMBO, tag)
        stimulus.frame(FEEDER, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        data = packets.test_frame(station(EGRESS), source(BLOCKER), LONG, tag)
        blocker = stimulus.frame(BLOCKER, cycle + 100, data, lane=rng.choice((0, 8)))
        tag += 1
        data = packets.test_frame(UNKNOWN, source(INGRESS), SHORT, tag, vid=VID)
        flood = stimulus.frame(INGRESS, cycle + 150, data, lane=rng.choice((0, 8)))
        tag += 1
        data = packets.test_frame(station(EGRESS), source(INGRESS), SHORT, tag, vid=VID)
        queued = stimulus.frame(INGRESS, cycle + 150, data, lane=-1)
        tag += 1
        data = packets.multicast_frame(GROUP_TAGGED, source(INGRESS), SHORT, tag, vid=VID)
        multicast = stimulus.frame(INGRESS, cycle + 280 + offset, data, lane=rng.choice((0, 8)))
        tag += 1
        rounds.append(("multicast queue", flood, blocker, queued, multicast))
        cycle += 1700 + rng.randrange(tb.PATTERN_PERIOD)
    stimulus.notes["rounds"] = rounds
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 2000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """While a copy to egress 6 decided before C has not had its /T/ taken by D - 2 of C, C is
    read from the buffer."""
    departures = copy_departures(matcher)
    pcs, switches, initial, phase = tx_timing(log, scenario, EGRESS)
    idle_otherwise = {}
    for kind, flood, blocker, queued, multicast in scenario["notes"]["rounds"]:
        ahead = [ident for ident in (flood, blocker, queued) if ident is not None]
        keys = [(ident, EGRESS) for ident in ahead + [multicast]]
        if any(key not in departures for key in keys):
            tally.check("queued-other-class", False,
                        f"{kind} round of frames {ahead + [multicast]}: not every copy to egress "
                        f"{EGRESS} was delivered")
            continue
        copy, frame = departures[(multicast, EGRESS)]
        decided = decision_cycle(copy.sof_cycle, tb.SPEED_25G, pcs[INGRESS]["rx_phase"])
        launch = tb.first_strobe(copy.sof_cycle + tb.L_LAUNCH[tb.SPEED_25G], tb.SPEED_25G, phase)
        tails = {ident: speed_rule.tail_strobe(departures[(ident, EGRESS)][1], switches,
                                               initial, phase) for ident in ahead}
        queued_frame = departures[(queued, EGRESS)][1]
        print(f"{kind}: C {multicast} D {decided}, tails {tails}, B {queued} /S/ "
              f"{queued_frame.cycle}, C /S/ {frame.cycle} launch {launch}")
        if all(tail <= decided - 2 for tail in tails.values()):
            continue

        # A copy decided earlier and not yet gone keeps egress 6 busy for C
        others_gone = all(tail <= decided - 2 for ident, tail in tails.items() if ident != queued)
        idle_otherwise[kind] = idle_otherwise.get(kind, 0) + others_gone
        eof = log.rx_end.get(multicast, copy.sof_cycle)
        bound = earliest_departure(copy, eof, tb.SPEED_25G)
        tally.check("queued-other-class", frame.cycle != launch and frame.cycle >= bound,
                    f"{kind}: multicast frame {multicast} (SOF {copy.sof_cycle}, D {decided}) "
                    f"left egress {EGRESS} at its launch strobe {frame.cycle} (prefill bound "
                    f"{bound}) while unicast frame {queued} of the same ingress, decided "
                    f"earlier, was still queued (/S/ out at {queued_frame.cycle}, /T/ taken at "
                    f"{tails[queued]}); tails of the copies ahead {tails}")
    for kind in ("unicast queue", "multicast queue"):
        print(f"{kind}: rounds with B queued on an otherwise idle egress: "
              f"{idle_otherwise.get(kind, 0)}")
        tally.check("coverage", idle_otherwise.get(kind, 0) >= MIN_IDLE_ROUNDS,
                    f"{kind}: only {idle_otherwise.get(kind, 0)} rounds had B queued on an "
                    "otherwise idle egress")
