"""An egress committed from 10G to 25G after a copy to it was granted and before the copy starts."""

from egress_speed_up_chain import build_change

# The egress frees at about the cycle its holder's frame should end, and the
# copy's prefill of 14 words takes some 60 cycles to arrive
DELAY = 25


def build(seed):
    return build_change(seed, "egress_speed_up_read", 0, DELAY)
