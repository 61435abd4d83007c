"""25G runts at receive phases 15, 17, 18, 19, 21, 22, 23, 25 against every transmit phase (see runt_rx_phases_25g)."""

import runt_rx_phases_25g as base

check = base.check


def build(seed):
    return base.build(seed, name="runt_rx_phases_25g_c")
