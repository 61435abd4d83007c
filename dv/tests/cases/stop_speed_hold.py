"""Stops of a 10G egress raised to 25G while a fast-path copy to it is held for the rise.

A 10G cut-through ingress sends a frame to an idle 10G egress, and a COMMIT raises the egress
to 25G between the frame's decision and its launch cycle, so the copy is held until its end is
in the egress FIFO. The egress is then stopped at an offset from the frame's /S/, before the
held copy's /S/ leaves, while it is on the wire or after it has gone, and restarted, after
which a 64-byte probe from a 25G ingress must leave it whole. Every copy must leave whole, be
cut short and stomped, or be discarded and counted once in CNT_DROP_STOPPED of the egress or
CNT_DROP_DISABLED of its ingress, and each held copy counts once in CNT_SPEED_HOLD of its
ingress. The egress goes back to 10G once it is idle. The case runs on the 4-port build, whose
eight pages per port hold one frame of the 1,518-byte MTU, so the trials are far apart.
"""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, unicast_entries
from model import registers as reg
from stop_common import check_stops, read_counters, send, stop_port

INGRESS = 0
EGRESS = 1
PROBE_INGRESS = 2
SIZES = (1518, 600)
# Issue of the raising COMMIT after the frame's /S/, so that the new speed is committed
# between the decision and the launch cycle
RAISE_OFFSETS = (7, 8)
# Stop after the frame's /S/, in parts of the frame's time at the ingress: while the held copy
# waits for its end, around its /S/ and /T/, and after it has gone
STOP_PARTS = (0.05, 0.3, 0.7, 0.95, 1.0, 1.02, 1.04, 1.06, 1.1, 1.2, 1.4, 2.0)
STOP_LENGTH = 60
SPACING = 3400
COMMIT_AFTER_WRITES = 30
LOWER_AFTER = 2600


def set_speed(stimulus, speed, commit):
    stimulus.write(reg.port_reg(EGRESS, reg.PORT_CFG), speed | (1 << 1),
                   cycle=commit - COMMIT_AFTER_WRITES)
    stimulus.change_speed_at_gap(EGRESS, speed, commit)
    stimulus.write(reg.COMMIT, 1, cycle=commit)


def build(seed):
    speeds = {INGRESS: SPEED_10G, EGRESS: SPEED_10G}
    stimulus, rng = new_case("stop_speed_hold", 4, seed, speeds)
    stimulus.notes["strict_restart"] = True
    stimulus.notes["stop_rule"] = True
    stimulus.notes["speed_rule"] = True
    stimulus.notes["stops"] = []
    configure(stimulus, mtu=1518)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.go()

    cycle = 200
    for size in SIZES:
        for part in STOP_PARTS:
            stop_offset = int(part * frame_cycles(size, SPEED_10G))
            raise_offset = rng.choice(RAISE_OFFSETS)
            send(stimulus, INGRESS, EGRESS, size, cycle, lane=rng.choice((0, 8)))
            set_speed(stimulus, SPEED_25G, cycle + raise_offset)
            stop_port(stimulus, EGRESS, rng.choice(("soft", "disable")), cycle + stop_offset,
                      STOP_LENGTH, "egress", PROBE_INGRESS)
            set_speed(stimulus, SPEED_10G, cycle + LOWER_AFTER)
            cycle += SPACING

    read_counters(stimulus, cycle + 2000)
    stimulus.read_counters([INGRESS], ("speed_hold",))
    stimulus.notes["max_cycles"] = cycle + 30_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    check_stops(tally, expected, log, matcher, scenario)
