"""10G permutation traffic on 8 ports at full load in long bursts of each size: no loss."""

import sustained
from common import SPEED_10G

BURSTS = ((64, 400), (65, 400), (96, 300), (128, 300), (256, 300), (1518, 100),
          (sustained.RANDOM, 150))


def build(seed):
    speeds = {port: SPEED_10G for port in range(8)}
    return sustained.build_permutation("permutation_10g", 8, seed, speeds,
                                       [list(range(8))], BURSTS)


check = sustained.check_permutation
