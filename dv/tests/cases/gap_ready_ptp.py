"""The backlog of gap_ready with PTP Syncs among the frames to an egress with correction on."""

import gap_ready


def build(seed):
    return gap_ready.build(seed, ptp=True)


check = gap_ready.check
