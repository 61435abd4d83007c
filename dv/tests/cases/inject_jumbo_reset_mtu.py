"""A 9,212-byte frame injected to eight ports at alternate speeds with the CPU port's MTU at its
reset value of 1,518 (see inject_over_cpu_mtu)."""

import inject_over_cpu_mtu as base

check = base.check


def build(seed):
    return base.build(seed, ports=8, name="inject_jumbo_reset_mtu", cpu_mtu=None,
                      sizes=(9216, 9216), period=6000)
