"""Six 9,216-byte frames back to back at line rate from one ingress to one idle egress.

Every port runs at 25G cut-through with MTU 9,216, which reserves 37 of an ingress's 64 pages at
each SOF. The first frame takes the fast path, and the others are decided while the egress still
sends the frame ahead, so they are read from the buffer. Pages go back to the free list as soon
as they have been written and no remaining copy needs them, so no frame is lost: every frame
leaves the egress whole and CNT_DROP_ADMISSION of the ingress stays at zero.
"""

from common import COUNTERS, configure, counter_values, new_case, source, station
from common import unicast_entries
from model import packets

INGRESS = 4
EGRESS = 5
JUMBO = 9216
BURST = 6
LANES = (0, 8)
PERIOD = 12000


def build(seed):
    stimulus, rng = new_case("jumbo_back_to_back", 8, seed)
    # Runs on past a bound checker's report, so that both bursts are seen
    stimulus.notes["error_limit"] = 1000
    configure(stimulus, mtu=JUMBO)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.go()

    tag = 0
    cycle = 100
    bursts = []
    for lane in LANES:
        burst = []
        for position in range(BURST):
            data = packets.test_frame(station(EGRESS), source(INGRESS), JUMBO, tag)
            # Every frame is due at once, so each after the first starts at the shortest gap
            # that the gap rule allows
            burst.append(stimulus.frame(INGRESS, cycle, data, lane=-1 if position else lane))
            tag += 1
        bursts.append(burst)
        cycle += PERIOD
    stimulus.notes["bursts"] = bursts
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_admission",),
                           cycle=cycle)
    stimulus.drain = 4000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every jumbo frame left the egress whole, and none counted as an admission drop."""
    sent = {copy.frame_id: frame.cycle for copy, frame in matcher.matched}
    for burst in scenario["notes"]["bursts"]:
        for position, ident in enumerate(burst):
            _, sof, lane = log.rx.get(ident, (None, None, None))
            tally.check("no-loss", ident in sent,
                        f"frame {position + 1} of a burst (frame {ident}, /S/ {sof} lane {lane}) "
                        f"never left port {EGRESS}")
    admission = counter_values(log).get((INGRESS, "drop_admission"))
    tally.check("no-loss", admission == 0,
                f"CNT_DROP_ADMISSION of port {INGRESS} reads {admission}")
