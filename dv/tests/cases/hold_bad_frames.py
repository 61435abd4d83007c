"""Bad frames whose fast-path copy is held because its 10G egress rose to 25G.

A 10G cut-through ingress sends frames with a bad FCS, a code error, or too short, to an idle
10G egress, and a COMMIT raises the egress to 25G between the frame's decision and its launch
cycle. The copy was granted on the fast path, so it has started: it must leave whole and
stomped once its end is in the egress FIFO, and it counts once in CNT_SPEED_HOLD of its
ingress. The egress goes back to 10G once it is idle.
"""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, new_case, source, station
from common import unicast_entries
from model import packets
from model import registers as reg

INGRESS = 0
EGRESS = 1
SIZES = (40, 64, 65, 600, 1518)
FAULTS = ("fcs", "code", "good")
RAISE_OFFSETS = (7, 8)
SPACING = 1600
LOWER_AFTER = 1000
COMMIT_AFTER_WRITES = 30


def set_speed(stimulus, speed, commit):
    stimulus.write(reg.port_reg(EGRESS, reg.PORT_CFG), speed | (1 << 1),
                   cycle=commit - COMMIT_AFTER_WRITES)
    stimulus.change_speed_at_gap(EGRESS, speed, commit)
    stimulus.write(reg.COMMIT, 1, cycle=commit)


def build(seed):
    speeds = {INGRESS: SPEED_10G, EGRESS: SPEED_10G}
    stimulus, rng = new_case("hold_bad_frames", 4, seed, speeds)
    stimulus.notes["speed_rule"] = True
    configure(stimulus, mtu=1518)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.go()

    tag = 0
    cycle = 200
    for size in SIZES:
        for fault in FAULTS:
            data = packets.test_frame(station(EGRESS), source(INGRESS), max(size, 64), tag)
            if size < 64:
                data = data[:size - 4]
            if fault == "fcs":
                stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)))
                stimulus.frames[-1]["data"] = corrupt_fcs(stimulus.frames[-1]["data"])
            elif fault == "code":
                stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)),
                               code_error=len(data) // 2)
            else:
                stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            set_speed(stimulus, SPEED_25G, cycle + rng.choice(RAISE_OFFSETS))
            set_speed(stimulus, SPEED_10G, cycle + LOWER_AFTER)
            cycle += SPACING

    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("speed_hold",),
                           cycle=cycle + 400)
    return stimulus


def corrupt_fcs(hex_data):
    raw = bytearray.fromhex(hex_data)
    raw[-1] ^= 0xFF
    return raw.hex()
