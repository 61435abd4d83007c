"""Permutation traffic at full load on 8 ports, four at 10G and four at 25G, each pair of one
speed: no loss."""

import sustained
from common import SPEED_10G, SPEED_25G

BURSTS = ((64, 400), (65, 400), (96, 300), (128, 300), (256, 300), (1518, 100),
          (sustained.RANDOM, 150))
SLOW = (0, 3, 4, 7)
FAST = (1, 2, 5, 6)


def build(seed):
    speeds = {port: SPEED_10G if port in SLOW else SPEED_25G for port in range(8)}
    return sustained.build_permutation("permutation_mixed", 8, seed, speeds,
                                       [list(SLOW), list(FAST)], BURSTS)


check = sustained.check_permutation
