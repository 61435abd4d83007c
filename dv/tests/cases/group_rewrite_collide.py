"""Group frames whose lookups meet rewrites and the delete of their group, at 25G and 10G."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source
from model import packets
from model import registers as reg

GROUP = 0xE1550001
OLD_MAP = (1 << 1) | (1 << 2) | (1 << 5)
NEW_MAP = (1 << 2) | (1 << 3) | (1 << 7)
# Rewrites back and forth, then the delete (no map)
COMMANDS = ((400, NEW_MAP), (800, OLD_MAP), (1200, NEW_MAP), (1600, OLD_MAP), (2000, NEW_MAP),
            (2400, OLD_MAP), (2800, None))
# Ingress and the spacing of its group frames, kept below what a 10G port of the map can send
SENDERS = ((0, 40), (4, 60))
STATUS_OK = 0
STATUS_EXISTS = 3


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("group_rewrite_collide", 8, seed, speeds)
    stimulus.notes["table_either"] = True
    configure(stimulus)
    # Misses are dropped, so a deleted group sends nothing
    stimulus.write(reg.FORWARD_CTRL, 0x21)
    stimulus.mc_insert(1, GROUP, OLD_MAP)
    stimulus.go()

    tag = 0
    for ingress, spacing in SENDERS:
        speed = stimulus.pcs[ingress]["speed"]
        at = 100 + rng.randrange(spacing)
        while at < COMMANDS[-1][0] + 300:
            data = packets.multicast_frame(GROUP, source(ingress), 64, tag)
            stimulus.frame(ingress, at, data, lane=rng.choice((0, 8)))
            tag += 1
            at += max(spacing + rng.randrange(-3, 4), frame_cycles(64, speed))

    stimulus.write(reg.TBL_VID, 1)
    stimulus.write(reg.TBL_KEY_LO, GROUP)
    stimulus.write(reg.TBL_KEY_HI, 0)
    stimulus.write(reg.TBL_MAP_HI, 0)
    # The rewrites find the group present and end with TBL_EXISTS, checked below
    stimulus.notes["table_status_own"] = list(range(1, len(COMMANDS)))
    for cycle, port_map in COMMANDS:
        if port_map is None:
            operation = reg.TBL_OP_DELETE
        else:
            operation = reg.TBL_OP_INSERT
            stimulus.write(reg.TBL_MAP_LO, port_map, cycle=cycle - 20)
        stimulus.write(reg.TBL_CMD, operation | (reg.TBL_MC << 4) | (1 << 8), cycle=cycle)
        stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=COMMANDS[-1][0] + 4000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """A frame that met a command leaves on the old map or the new one, whole, never a mix."""
    wanted = [STATUS_EXISTS] * (len(COMMANDS) - 1) + [STATUS_OK]
    statuses = [(data >> 2) & 7 for _, _, address, data, *_ in log.polls
                if address == reg.TBL_STATUS][1:]
    tally.check("collide", statuses == wanted, f"commands ended with {statuses}")
    seen = {}
    for copy, frame in matcher.matched:
        seen.setdefault(copy.frame_id, set()).add(frame.port)
    mixed = 0
    for ident, (main, other) in sorted(expected.either.items()):
        ports = seen.get(ident, set())
        mixed += ports not in (main, other)
        tally.check("collide", ports in (main, other), f"frame {ident} left on {sorted(ports)}, "
                    f"either {sorted(main)} or {sorted(other)}")
    tally.check("collide", len(expected.either) >= 10,
                f"only {len(expected.either)} frames met a table command")
    print(f"frames meeting a table command: {len(expected.either)}, {mixed} mixed")
