"""A /S/ inside a frame after 32 to 48 bytes, so that the cut frame also ends before its decision
(see start_inside_frame)."""

import start_inside_frame as base

check = base.check


def build(seed):
    return base.build(seed, name="start_inside_runt", cuts=(32, 40, 48), rounds=3)
