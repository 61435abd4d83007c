"""25G runts at receive phases 26, 28, 29, 31, 32, 0, 1, 5 against every transmit phase (see runt_rx_phases_25g)."""

import runt_rx_phases_25g as base

check = base.check


def build(seed):
    return base.build(seed, name="runt_rx_phases_25g_d")
