"""A /S/ inside a frame ends it with a code error and starts the next frame.

A 25G cut-through ingress sends a 150-byte frame to the station behind port 1 whose data stops
after 56 to 120 bytes with the /S/ of a good 100-byte frame to the same station, in lane 0 or
lane 8, with no /T/ in between. The first frame counts as a code error and its copy leaves
stomped or not at all. The second is received, counted and forwarded like any other frame.
start_inside_runt cuts the first frame shorter, so that it also ends before its decision.
"""

from common import COUNTERS, early_verdict_ingress, new_case, source, station
from model import packets
from model import timebase as tb
from model.ethernet import with_fcs
from model.stimulus import START_INSIDE

INGRESS = 0
EGRESS = 1
MTU = 300
CUT_SIZE = 150
NEXT_SIZE = 100
# Bytes of the cut frame before the /S/, each a multiple of eight so that /S/ is in lane 0 or 8
CUT_AFTER = range(56, 121, 8)
LANES = (0, 8)
PERIOD = 400


def build(seed, ports=4, name="start_inside_frame", cuts=CUT_AFTER, rounds=1):
    stimulus, rng = new_case(name, ports, seed)
    early_verdict_ingress(stimulus, rng, INGRESS, MTU, (EGRESS,))

    trials = [(cut, lane) for cut in cuts for lane in LANES] * rounds
    rng.shuffle(trials)
    tag = 0
    cycle = 100
    pairs = []
    for cut, lane in trials:
        start = cycle + rng.randrange(tb.PATTERN_PERIOD)
        data = with_fcs(packets.test_frame(station(EGRESS), source(INGRESS), CUT_SIZE, tag))
        first = stimulus.frame(INGRESS, start, data[:cut], lane=lane, fcs=False,
                               code_error=START_INSIDE)
        tag += 1
        data = packets.test_frame(station(EGRESS), source(INGRESS), NEXT_SIZE, tag)
        second = stimulus.frame(INGRESS, start, data, lane=-1)
        tag += 1
        pairs.append((first, second, cut, lane))
        cycle += PERIOD
    stimulus.notes["pairs"] = pairs
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_admission",),
                           cycle=cycle + 500)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The frame that each /S/ starts left port 1, and started where the testbench put it."""
    sent = {copy.frame_id for copy, _ in matcher.matched}
    for first, second, cut, lane in scenario["notes"]["pairs"]:
        _, sof, _ = log.rx.get(first, (None, None, None))
        _, inner_sof, inner_lane = log.rx.get(second, (None, None, None))
        tally.check("start-inside", inner_lane == (lane + 8 + cut) % 16,
                    f"frame {second} started in lane {inner_lane}, not right after the cut")
        tally.check("start-inside", second in sent,
                    f"frame {first} (/S/ {sof} lane {lane}) cut after {cut} bytes by the /S/ of "
                    f"frame {second} in lane {inner_lane} at {inner_sof}: frame {second} never "
                    f"left port {EGRESS}")
