"""CPU queue at a page limit that leaves exactly the room a 9,216-byte frame reserves."""

import jumbo_trailer_full_buffer as jumbo
from model.switch import PAGES, pages

check = jumbo.check


def build(seed):
    return jumbo.build(seed, name="cpu_limit_edge", limit=PAGES - pages(jumbo.JUMBO),
                       targets=((1, 1), (4, 2)))
