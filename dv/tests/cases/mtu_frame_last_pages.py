"""A frame of exactly the ingress MTU admitted into the last pages that its MTU reserves.

Each 4-port build ingress has 8 pages. A 10G frame from port 2 keeps 10G egress 1 busy on the
fast path while a 25G ingress queues one-page frames for egress 1 until the free pages just cover
what its MTU reserves, then sends a frame of exactly its MTU in lane 8 or lane 0. Port 0 runs at
MTU 240 (one page) behind seven queued frames, and port 3 at MTU 1,520 (six pages) behind two. A
frame once admitted is never cut short by the buffer, so the MTU frame leaves whole, or, had
admission refused it, counts in CNT_DROP_ADMISSION.
"""

from common import COUNTERS, SPEED_10G, configure, counter_values, new_case, source, station
from common import unicast_entries
from model import packets
from model import timebase as tb

EGRESS = 1
BLOCKER = 2
BLOCKER_SIZE = 1518
# (ingress, MTU, one-page frames queued ahead of the MTU frame)
SETUPS = ((0, 240, 7), (3, 1520, 2))
SMALL_SIZES = range(128, 135)
LANES = (8, 0)
ROUNDS = 3
PERIOD = 1400


def build(seed):
    stimulus, rng = new_case("mtu_frame_last_pages", 4, seed,
                             speeds={EGRESS: SPEED_10G, BLOCKER: SPEED_10G})
    # Runs on past a bound checker's report, so that every round is seen
    stimulus.notes["error_limit"] = 1000
    per_port = {port: {"mtu": mtu} for port, mtu, _ in SETUPS}
    configure(stimulus, per_port=per_port)
    unicast_entries(stimulus, (EGRESS,))
    stimulus.go()

    tag = 0
    cycle = 100
    tests = []
    for _ in range(ROUNDS):
        for ingress, mtu, queued in SETUPS:
            for lane in LANES:
                data = packets.test_frame(station(EGRESS), source(BLOCKER), BLOCKER_SIZE, tag)
                stimulus.frame(BLOCKER, cycle + rng.randrange(tb.PATTERN_PERIOD), data,
                               lane=rng.choice(LANES))
                tag += 1
                start = cycle + 60
                for _ in range(queued):
                    size = rng.choice(SMALL_SIZES)
                    data = packets.test_frame(station(EGRESS), source(ingress), size, tag)
                    stimulus.frame(ingress, start, data, lane=-1)
                    tag += 1
                data = packets.test_frame(station(EGRESS), source(ingress), mtu, tag)
                # Admission may refuse it, which the check below accepts when counted
                ident = stimulus.frame(ingress, start, data, lane=lane, must=False)
                tag += 1
                tests.append((ident, ingress, mtu, lane))
                cycle += PERIOD
    stimulus.notes["tests"] = tests
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_admission",),
                           cycle=cycle + 500)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every MTU frame left whole, or counted as an admission drop of its ingress."""
    sent = {copy.frame_id for copy, _ in matcher.matched}
    counters = counter_values(log)
    lost = {}
    for ident, ingress, mtu, lane in scenario["notes"]["tests"]:
        if ident not in sent:
            lost.setdefault(ingress, []).append(ident)
            _, sof, _ = log.rx.get(ident, (None, None, None))
            print(f"MTU frame {ident} ({mtu} bytes, port {ingress}, /S/ {sof} lane {lane}) did "
                  f"not leave port {EGRESS}")
    for ingress, mtu, _ in SETUPS:
        admission = counters.get((ingress, "drop_admission"))
        missing = len(lost.get(ingress, []))
        tally.check("admitted-whole", admission == missing,
                    f"port {ingress} (MTU {mtu}): {missing} MTU frames never left "
                    f"({lost.get(ingress, [])}), CNT_DROP_ADMISSION reads {admission}")
