"""A multicast group rewritten, then deleted, while its frames arrive and wait in queues."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

GROUP = 0xE1330001
OLD_MAP = (1 << 1) | (1 << 2) | (1 << 3) | (1 << 5) | (1 << 6)
NEW_MAP = (1 << 2) | (1 << 3) | (1 << 7)
# Group ingress and its long frame's lead before each table command
GROUP_INGRESS = {0: 150, 4: 300}
# Feeders keep ports 3 (25G) and 6 (10G) busy with jumbo frames
FEEDERS = ((2, 3), (7, 6))
CHANGES = (700, 1900)
# Frame starts keep clear of each table command, where the order is free
CLEAR = (40, 60)
PHASE = 1200
BRIDGE = 2000
STATUS_OK = 0
STATUS_EXISTS = 3


def group_frames(stimulus, rng, start, change, tag):
    for ingress, lead in GROUP_INGRESS.items():
        speed = stimulus.pcs[ingress]["speed"]
        at = start
        while True:
            size = rng.choice((64, 128, 300, 700))
            if at + frame_cycles(size, speed) + 20 >= change - lead:
                break
            data = packets.multicast_frame(GROUP, source(ingress), size, tag)
            stimulus.frame(ingress, at, data, lane=rng.choice((0, 8)))
            tag += 1
            at += frame_cycles(size, speed) + rng.randrange(20, 120)
        if change < 10**6:
            # Still arriving when the table command runs
            data = packets.multicast_frame(GROUP, source(ingress), BRIDGE, tag)
            stimulus.frame(ingress, change - lead, data, lane=0)
            tag += 1
    return tag


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("group_rewrite_inflight", 8, seed, speeds)
    per_port = {port: {"mtu": 9216} for port, _ in FEEDERS}
    configure(stimulus, mtu=BRIDGE, per_port=per_port)
    # Misses are dropped, so a deleted group sends nothing
    stimulus.write(reg.FORWARD_CTRL, 0x21)
    stimulus.mc_insert(1, GROUP, OLD_MAP)
    for _, egress in FEEDERS:
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    tag = 0
    for feeder, egress in FEEDERS:
        at = 20
        speed = stimulus.pcs[feeder]["speed"]
        while at < CHANGES[-1] + PHASE:
            data = packets.test_frame(station(egress), source(feeder), 9216, tag)
            stimulus.frame(feeder, at, data, lane=0)
            tag += 1
            at += frame_cycles(9216, speed) + 5

    start = 100
    for change in CHANGES + (10**6,):
        tag = group_frames(stimulus, rng, start, min(change, start + PHASE), tag)
        start = change + CLEAR[1] + 40

    # Rewrite, then delete, with only the command write placed in time
    stimulus.write(reg.TBL_VID, 1)
    stimulus.write(reg.TBL_KEY_LO, GROUP)
    stimulus.write(reg.TBL_KEY_HI, 0)
    stimulus.write(reg.TBL_MAP_LO, NEW_MAP)
    stimulus.write(reg.TBL_MAP_HI, 0)
    # The rewrite finds the group present and ends with TBL_EXISTS, checked below
    stimulus.notes["table_status_own"] = [3]
    stimulus.write(reg.TBL_CMD, reg.TBL_OP_INSERT | (reg.TBL_MC << 4) | (1 << 8),
                   cycle=CHANGES[0])
    stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
    stimulus.write(reg.TBL_CMD, reg.TBL_OP_DELETE | (reg.TBL_MC << 4) | (1 << 8),
                   cycle=CHANGES[1])
    stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=CHANGES[-1] + 12000)
    stimulus.notes["max_cycles"] = 600_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """No group frame may start inside a table command, and each one is seen in flight."""
    commands = [(issue, done) for issue, done, address, _, _ in log.writes
                if address == reg.TBL_CMD and issue > log.epochs.get(1, 0)]
    polls = [done for _, done, address, *_ in log.polls if address == reg.TBL_STATUS]
    tally.check("rewrite", len(commands) == 2, f"{len(commands)} table commands in traffic")
    statuses = [(data >> 2) & 7 for _, _, address, data, *_ in log.polls
                if address == reg.TBL_STATUS][3:5]
    tally.check("rewrite", statuses == [STATUS_EXISTS, STATUS_OK],
                f"rewrite and delete ended with {statuses}")
    for issue, done in commands:
        finish = min((cycle for cycle in polls if cycle > done), default=None)
        tally.check("rewrite", finish is not None, f"table command at {issue} never finished")
        if finish is None:
            continue
        inside = [ident for ident, (port, sof, _) in log.rx.items()
                  if port in GROUP_INGRESS and issue - CLEAR[0] <= sof <= finish + CLEAR[1]]
        tally.check("rewrite", not inside, f"frames {inside} start within the command at {issue}")
        # Copies looked up before the command that leave after it
        late = [copy.frame_id for copy, frame in matcher.matched
                if copy.sof_cycle < issue and frame.cycle > finish]
        tally.check("rewrite", len(late) >= 2,
                    f"only {len(late)} old-map copies leave after the command at {issue}")
