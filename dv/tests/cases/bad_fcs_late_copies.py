"""A bad FCS found after several copies of a group have started, at 10G and at 25G."""

from common import (COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source,
                    station)
from model import ethernet as eth
from model import packets

GROUP_25G = 0xE1200001
GROUP_10G = 0xE1200002
SIZES = (1518, 9216, 256)

# Ingress, its group, the group's ports, and the port kept busy with its feeder
PLANS = (
    (0, GROUP_25G, (1, 2, 3, 4, 5), 3, 2),
    (4, GROUP_10G, (1, 5, 6, 7), 7, 5),
)


def corrupt(data, position):
    frame = bytearray(eth.with_fcs(data))
    frame[position] ^= 0x81
    return bytes(frame)


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("bad_fcs_late_copies", 8, seed, speeds)
    configure(stimulus, mtu=9216)
    for _, group, ports, busy, _ in PLANS:
        stimulus.mc_insert(1, group, sum(1 << port for port in ports))
        stimulus.uc_insert(1, packets.mac_bytes(station(busy)), busy)
    stimulus.go()

    tag = 0
    cycle = 20
    for ingress, group, _, busy, feeder in PLANS:
        speed = stimulus.pcs[ingress]["speed"]
        for size in SIZES:
            for bad in (True, False, True):
                # Keep one group port busy, so its copy waits in the buffer
                filler = packets.test_frame(station(busy), source(feeder), 9216, tag)
                stimulus.frame(feeder, cycle, filler)
                tag += 1

                start = cycle + 300
                data = packets.multicast_frame(group, source(ingress), size, tag)
                lane = rng.choice((0, 8))
                if bad:
                    # The damage sits in the last word, so only the FCS can find it
                    stimulus.frame(ingress, start, corrupt(data, len(data) - 3), lane=lane,
                                   fcs=False)
                else:
                    stimulus.frame(ingress, start, data, lane=lane)
                tag += 1
                cycle = start + max(frame_cycles(size, speed),
                                    frame_cycles(9216, stimulus.pcs[busy]["speed"]) - 300) + 400
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every bad frame must have reached the wire on at least two ports before its verdict."""
    stomped = {}
    for copy, frame in matcher.matched:
        if frame.error:
            stomped[copy.frame_id] = stomped.get(copy.frame_id, 0) + 1
    for ident, result in expected.results.items():
        if result.get("error") == "fcs":
            tally.check("late-verdict", stomped.get(ident, 0) >= 2,
                        f"bad frame {ident} was stomped on {stomped.get(ident, 0)} ports")
