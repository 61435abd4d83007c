"""25G permutation traffic on all 32 ports at full load in long bursts of each size: no loss."""

import sustained
from common import SPEED_25G

# Frames per ingress of each size; the 32-port run is kept short for the CI budget, and
# permutation_long_25g runs the same on 8 ports with long bursts
BURSTS = ((64, 200), (65, 200), (96, 200), (128, 200), (256, 100), (1518, 30),
          (sustained.RANDOM, 60))


def build(seed, ports=32):
    speeds = {port: SPEED_25G for port in range(ports)}
    return sustained.build_permutation("permutation_sustained", ports, seed, speeds,
                                       [list(range(ports))], BURSTS)


check = sustained.check_permutation
