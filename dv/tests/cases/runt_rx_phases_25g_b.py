"""25G runts at receive phases 2, 4, 6, 8, 9, 11, 13, 14 against every transmit phase (see runt_rx_phases_25g)."""

import runt_rx_phases_25g as base

check = base.check


def build(seed):
    return base.build(seed, name="runt_rx_phases_25g_b")
