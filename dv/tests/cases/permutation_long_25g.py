"""25G permutation traffic on 8 ports at full load in long bursts of each size: no loss."""

import sustained
from common import SPEED_25G

BURSTS = ((64, 600), (65, 600), (96, 500), (128, 500), (256, 400), (1518, 300),
          (sustained.RANDOM, 300))


def build(seed):
    speeds = {port: SPEED_25G for port in range(8)}
    return sustained.build_permutation("permutation_long_25g", 8, seed, speeds,
                                       [list(range(8))], BURSTS)


check = sustained.check_permutation
