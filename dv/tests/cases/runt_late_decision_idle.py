"""Runts decided after the next frame of their port has started, with every egress idle.

The input of runt_late_decision without the frames that keep port 1 busy. A runt's copy to idle
port 1 may leave stomped or be dropped, and the next frame must take the fast path to port 0.
A runt decided just before the next frame's header still takes the fast path, and its copy can
hold the ingress's bypass stream at the next frame's decision, which then misses its launch
cycle.
"""

import runt_late_decision


def build(seed, ports=4):
    assert ports == 4
    return runt_late_decision.build(seed, name="runt_late_decision_idle", busy=False)


check = runt_late_decision.check
