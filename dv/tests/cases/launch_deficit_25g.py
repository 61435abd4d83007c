"""The fast-path launch sweep of launch_deficit_10g with every port at 25G."""

import launch_deficit_10g
from common import SPEED_25G


def build(seed):
    return launch_deficit_10g.build(seed, speed=SPEED_25G)


check = launch_deficit_10g.check
