"""Short PTP event messages over UDP, stored whole and sent back to back to 25G egresses with
correction on (design review row 22).

Every ingress is store-and-forward, so each copy is read from the buffer. A long plain frame
ahead of each run of messages lets the checker know when a message is whole in the egress
FIFO, and each such gap must then be the shortest that the deficit idle count allows, with
/S/ in lane 0 where that gives lane 0.
"""

import ptp_sync_lane0_25g as runs

PAIRS = ((0, 1, ("udp", "udp-tagged")),
         (2, 3, ("udp", "udp-no-checksum")),
         (4, 5, ("udp-tagged",)),
         (6, 7, ("udp", "udp-tagged", "udp-no-checksum")))
SIZES = (90, 94, 100, 110, 128)
READY_MIN = 300
UDP_READY_MIN = 150


def build(seed):
    return runs.build(seed, name="ptp_stored_udp_25g", rate_pairs=(), backlog_pairs=PAIRS,
                      sizes=SIZES)


def check(tally, expected, log, matcher, scenario):
    """Corrections everywhere, enough ready gaps before short messages over UDP, and a lane-0
    start wherever the shortest gap gives one."""
    runs.corrected(tally, expected, matcher)
    counts = runs.ready_reached(tally, matcher, READY_MIN)
    checked = getattr(matcher, "ready_checked", [])
    udp = sum(1 for _, frame, _, _ in checked if runs.eth.Parsed(frame.data).ptp_event)
    tally.check("gap-ready-reached", udp >= UDP_READY_MIN and counts.get("UDP", (0, 0))[0] > 0,
                f"only {udp} ready gaps before a message over UDP")
