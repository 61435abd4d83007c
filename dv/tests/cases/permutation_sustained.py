"""25G permutation traffic on every port at full load in long bursts of each size: no loss."""

import sustained
from common import SPEED_25G

# Frames per ingress of each size. CI runs the short bursts on the 8-port build, and
# make test-long the long ones on the 32-port build; permutation_long_25g runs longer
# bursts still on 8 ports in CI.
BURSTS = ((64, 60), (65, 60), (96, 60), (128, 60), (256, 30), (1518, 10),
          (sustained.RANDOM, 20))
LONG_BURSTS = ((64, 200), (65, 200), (96, 200), (128, 200), (256, 100), (1518, 30),
               (sustained.RANDOM, 60))


def build(seed, ports=8, bursts=BURSTS):
    speeds = {port: SPEED_25G for port in range(ports)}
    return sustained.build_permutation("permutation_sustained", ports, seed, speeds,
                                       [list(range(ports))], bursts)


def build_long(seed):
    return build(seed, ports=32, bursts=LONG_BURSTS)


check = sustained.check_permutation
