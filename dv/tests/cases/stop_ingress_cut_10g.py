"""A 10G ingress stopped while its fast-path copy to a 10G egress with a trailer is on the wire.

Each episode sends one 1,250-byte frame from 10G port 5 to idle 10G port 6, whose trailer is
appended, or to port 7, whose trailer replaces the FCS, both with PTP correction on. Port 5 is
disabled or soft-reset at a swept cycle of the frame, from 14 to 60 cycles after its /S/, so
that the stop falls at every phase of the receive words. The copy must leave stomped and
hold only bytes of the frame that port 5 received before the stop, and a frame sent after
each restart must leave whole.
"""

from common import SPEED_10G, configure, new_case, unicast_entries
from stop_common import check_stops, read_counters, send, stop_port

INGRESS = 5
EGRESSES = (6, 7)
# Trailer appended at port 6 and in place of the FCS at port 7
TRAILERS = {6: 1, 7: 2}
RX_PHASE = 25
SIZE = 1250
OFFSETS = tuple(range(14, 61))
STOP_LENGTH = 40
PERIOD = 450
# Cycles from the write that stops the port to the stop
IN_FORCE = 2


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("stop_ingress_cut_10g", 8, seed, speeds)
    stimulus.set_speed(INGRESS, SPEED_10G, rx_phase=RX_PHASE)
    stimulus.notes["strict_restart"] = True
    stimulus.notes["stop_rule"] = True
    stimulus.notes["stops"] = []
    per_port = {port: {"trailer": mode, "ptp": 1} for port, mode in TRAILERS.items()}
    configure(stimulus, per_port=per_port)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.go()

    start = 40
    for index, offset in enumerate(OFFSETS):
        egress = EGRESSES[index % 2]
        send(stimulus, INGRESS, egress, SIZE, start, lane=0)
        kind = ("disable", "soft")[(index // 2) % 2]
        stop_port(stimulus, INGRESS, kind, start + offset - IN_FORCE, STOP_LENGTH, "ingress",
                  egress)
        start += PERIOD
    read_counters(stimulus, start + 1000)
    stimulus.drain = 2000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    check_stops(tally, expected, log, matcher, scenario)
