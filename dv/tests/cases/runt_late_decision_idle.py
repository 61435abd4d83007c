"""Runts decided after the next frame of their port has started, with every egress idle.

The input of runt_late_decision without the frames that keep port 1 busy, so that each runt
takes the fast path to port 1 and leaves stomped while the next frame is decided, which must
still take the fast path to port 0.
"""

import runt_late_decision


def build(seed, ports=4):
    assert ports == 4
    return runt_late_decision.build(seed, name="runt_late_decision_idle", busy=False)


check = runt_late_decision.check
