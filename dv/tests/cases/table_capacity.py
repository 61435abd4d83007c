"""Both hash tables filled through the register bus, looked up by frames, then overfilled."""

from common import configure, new_case, source
from model import packets
from model import registers as reg

UNICAST_ENTRIES = 8192
GROUPS = 4096
# Every place of a table (two ways of buckets of four, and the stash), plus one
UNICAST_PLACES = 2 * 1280 * 4 + 8
GROUP_PLACES = 2 * 640 * 4 + 8
VIDS = (1, 10, 200, 3000)
UNICAST_SPACING = 40
GROUP_SPACING = 48

STATUS_OK = 0
STATUS_NOT_FOUND = 1
STATUS_FULL = 2


def random_mac(rng, used):
    while True:
        value = rng.getrandbits(48) & ~(1 << 40)
        if value and value >> 40 != 0x06 and value not in used:
            used.add(value)
            return value


def random_group(rng, used):
    while True:
        value = 0xE0000000 | rng.getrandbits(28)
        if value not in used:
            used.add(value)
            return value


def command(stimulus, op, table, own=False):
    """Start a command and wait for done; an owned status is judged by check() below."""
    stimulus.write(reg.TBL_CMD, op | (table << 4) | (1 << 8))
    if own:
        stimulus.notes["table_status_own"].append(stimulus.notes["table_polls"])
    stimulus.notes["table_polls"] += 1
    stimulus.poll(reg.TBL_STATUS, 0x3, 0x2, limit=2000)


def insert_unicast(stimulus, vid, key, port, own=False):
    stimulus.write(reg.TBL_VID, vid)
    stimulus.write(reg.TBL_KEY_LO, key & 0xFFFFFFFF)
    stimulus.write(reg.TBL_KEY_HI, key >> 32)
    stimulus.write(reg.TBL_PORT, port)
    command(stimulus, reg.TBL_OP_INSERT, reg.TBL_UC, own)


def insert_group(stimulus, vid, group, port_map, own=False):
    stimulus.write(reg.TBL_VID, vid)
    stimulus.write(reg.TBL_KEY_LO, group)
    stimulus.write(reg.TBL_MAP_LO, port_map)
    command(stimulus, reg.TBL_OP_INSERT, reg.TBL_MC, own)


def frame_for(vid, da, sa, tag, group=None):
    tag_vid = None if vid == 1 else vid
    if group is not None:
        return packets.multicast_frame(group, sa, 64, tag, vid=tag_vid)
    return packets.test_frame(da, sa, 64, tag, vid=tag_vid)


def build(seed):
    stimulus, rng = new_case("table_capacity", 4, seed)
    ports = stimulus.num_ports
    everyone = (1 << (ports + 1)) - 1
    stimulus.notes.update(table_status_own=[], table_polls=0, max_cycles=1_200_000)
    configure(stimulus, mtu=64)
    for vid in VIDS[1:]:
        stimulus.write(reg.TBL_VID, vid)
        stimulus.write(reg.TBL_MAP_LO, everyone)
        stimulus.write(reg.TBL_MAP_HI, 0)
        stimulus.write(reg.TBL_UNTAG_LO, 0)
        stimulus.write(reg.TBL_UNTAG_HI, 0)
        command(stimulus, reg.TBL_OP_VLAN_WRITE, reg.TBL_VLAN)
    stimulus.write(reg.TBL_MAP_HI, 0)

    # Unicast to capacity, then on until the table must be full
    used = set()
    unicast = [(rng.choice(VIDS), random_mac(rng, used), rng.randrange(ports))
               for _ in range(UNICAST_PLACES + 1)]
    for index, (vid, key, port) in enumerate(unicast):
        insert_unicast(stimulus, vid, key, port, own=index >= UNICAST_ENTRIES)

    # The high key half means nothing to the multicast table, so it is cleared once
    stimulus.write(reg.TBL_KEY_HI, 0)
    used = set()
    groups = []
    for _ in range(GROUP_PLACES + 1):
        port_map = 0
        while not port_map:
            port_map = sum(1 << port for port in range(ports) if rng.random() < 0.35)
        groups.append((rng.choice(VIDS), random_group(rng, used), port_map))
    for index, (vid, group, port_map) in enumerate(groups):
        insert_group(stimulus, vid, group, port_map, own=index >= GROUPS)

    # Every entry past capacity is looked up: found exactly when its insert said so
    for vid, key, _ in unicast[UNICAST_ENTRIES:]:
        stimulus.write(reg.TBL_VID, vid)
        stimulus.write(reg.TBL_KEY_LO, key & 0xFFFFFFFF)
        stimulus.write(reg.TBL_KEY_HI, key >> 32)
        command(stimulus, reg.TBL_OP_LOOKUP, reg.TBL_UC, own=True)
    for vid, group, _ in groups[GROUPS:]:
        stimulus.write(reg.TBL_VID, vid)
        stimulus.write(reg.TBL_KEY_LO, group)
        command(stimulus, reg.TBL_OP_LOOKUP, reg.TBL_MC, own=True)
    stimulus.go()

    # One frame for every entry inside the capacity
    tag = 0
    next_free = {port: 20 for port in range(ports)}
    for vid, key, port in unicast[:UNICAST_ENTRIES]:
        ingress = rng.choice([other for other in range(ports) if other != port])
        data = frame_for(vid, key.to_bytes(6, "big"), source(ingress), tag)
        stimulus.frame(ingress, next_free[ingress], data)
        next_free[ingress] += UNICAST_SPACING
        tag += 1
    for vid, group, port_map in groups[:GROUPS]:
        outside = [other for other in range(ports) if not (port_map >> other) & 1]
        ingress = rng.choice(outside or list(range(ports)))
        data = frame_for(vid, None, source(ingress), tag, group=group)
        stimulus.frame(ingress, next_free[ingress], data)
        next_free[ingress] += GROUP_SPACING
        tag += 1
    stimulus.notes["overflow"] = {"unicast": len(unicast) - UNICAST_ENTRIES,
                                  "groups": len(groups) - GROUPS}
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every frame reaches exactly its entry's ports. Past capacity an insert may fit or end
    full, and a full insert changes nothing."""
    wanted = {}
    for copy in expected.copies:
        wanted.setdefault(copy.frame_id, set()).add(copy.egress)
    seen = {}
    for copy, frame in matcher.matched:
        seen.setdefault(copy.frame_id, set()).add(frame.port)
    for ident in expected.frames:
        tally.check("lookup", ident in wanted and seen.get(ident) == wanted[ident],
                    f"frame {ident} left {sorted(seen.get(ident, ()))}, its entry gives "
                    f"{sorted(wanted.get(ident, ()))}")

    own = scenario["notes"]["table_status_own"]
    overflow = scenario["notes"]["overflow"]
    statuses = []
    table_polls = [poll for poll in log.polls if poll[2] == reg.TBL_STATUS]
    for index in own:
        if index >= len(table_polls):
            tally.check("overflow", False, f"table command {index} has no status in the log")
            return
        statuses.append((table_polls[index][3] >> 2) & 7)
    inserts = statuses[:overflow["unicast"] + overflow["groups"]]
    lookups = statuses[len(inserts):]
    for table, first, count in (("unicast", 0, overflow["unicast"]),
                                ("multicast", overflow["unicast"], overflow["groups"])):
        results = inserts[first:first + count]
        found = lookups[first:first + count]
        tally.check("overflow", STATUS_FULL in results,
                    f"{table}: no insert ended full although the last one cannot fit")
        for index, (status, lookup) in enumerate(zip(results, found)):
            tally.check("overflow", status in (STATUS_OK, STATUS_FULL),
                        f"{table} insert {index} past capacity ended with status {status}")
            wanted = STATUS_OK if status == STATUS_OK else STATUS_NOT_FOUND
            tally.check("overflow", lookup == wanted,
                        f"{table} entry {index} past capacity: insert {status}, lookup {lookup}")
        print(f"{table}: {results.count(STATUS_OK)} of {count} inserts past capacity fitted, "
              f"first full at {results.index(STATUS_FULL) if STATUS_FULL in results else None}")
