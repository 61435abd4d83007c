"""Groups that span idle and busy 10G and 25G egresses, the ingress itself included."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets

PORTS_10G = (0, 1, 2, 3)
# Each group lists its ingress first, then the egress kept busy by unicast traffic
GROUPS = (
    (0xE1090901, 0, 3, (0, 1, 2, 3, 4, 5)),
    (0xE1090902, 4, 6, (4, 5, 6, 7, 1, 2, 3)),
    (0xE1090903, 2, None, (0, 1, 2, 3, 4, 5, 6, 7)),
    (0xE1090904, 6, None, (0, 3, 4, 5, 6, 7)),
)
# Unicast source that keeps each busy egress occupied, one per speed of egress
BUSY_SOURCE = {3: 1, 6: 7}
SIZES = (64, 65, 200, 700, 1518)
ROUNDS = 6
ROUND_CYCLES = 2600


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in PORTS_10G}
    stimulus, rng = new_case("multicast_mixed_speed", ports, seed, speeds)
    configure(stimulus)
    for group, _, _, members in GROUPS:
        stimulus.mc_insert(1, group, sum(1 << port for port in members))
    unicast_entries(stimulus, BUSY_SOURCE)
    stimulus.go()

    tag = 0
    cycle = 20
    frames = []
    for _ in range(ROUNDS):
        for group, ingress, busy, _ in GROUPS:
            if busy is not None:
                holder = BUSY_SOURCE[busy]
                speed = stimulus.pcs[holder]["speed"]
                for repeat in range(3):
                    data = packets.test_frame(station(busy), source(holder, repeat), 1518, tag)
                    stimulus.frame(holder, cycle + repeat * frame_cycles(1518, speed), data)
                    tag += 1
            size = rng.choice(SIZES)
            vid = rng.choice((None, 1))
            data = packets.multicast_frame(group, source(ingress), size, tag, vid=vid)
            frames.append(stimulus.frame(ingress, cycle + 40 + rng.randrange(33), data,
                                         lane=rng.choice((0, 8))))
            tag += 1
            cycle += ROUND_CYCLES
    stimulus.notes["multicast_frames"] = frames
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Copies of one frame to idle egresses of the ingress speed share their /S/ cycle."""
    launched = {}
    for copy, frame in matcher.matched:
        if copy.fixed_cycle is not None:
            launched.setdefault(copy.frame_id, []).append((copy.egress, frame.cycle))
    for ident in scenario["notes"]["multicast_frames"]:
        copies = launched.get(ident, [])
        cycles = {cycle for _, cycle in copies}
        tally.check("same-cycle", len(copies) >= 2 and len(cycles) == 1,
                    f"frame {ident}: fast-path copies {sorted(copies)}")
