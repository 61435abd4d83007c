"""Port speed committed up and back at either side across the life of jumbo copies, beside other
streams to the same egresses and a bypass load of 65-byte frames.

Each round is built around one COMMIT that flips egresses 1 and 2 between 10G and 25G, the
rounds alternating up and down. In a round the loaded ingress sends a jumbo frame A (8,100 to
9,216 bytes) to egress 1, or as a multicast frame to egresses 1, 2 and 10G egress 4, whose three
copies are read on three streams at once, and then 65-byte frames to idle 25G egress 3 back to
back. Those take the fast path from a cut-through ingress, and at MTU 9,216 are not admitted
while A holds its pages, which keeps them on the wire only. Ingress 5 sends a 1,518-byte frame
to each of egresses 1 and 2 beside A (after A's end when A is stored). The loaded ingress is
port 0 in cut-through mode or port 6 in store-and-forward mode, so A is a buffered cut-through
copy, a fast-path copy (25G egress) or a stored copy. The COMMIT's offset counts from the cycle
by which A's prefill at 10G is in for a cut-through copy, and from A's end for a stored one, so
the offsets step across the read's grant, the prefill wait, the /S/ and the read. An ingress
holds one jumbo frame at a time, because admission reserves 37 pages of its 64 for a frame of
the MTU, so a round waits for A to leave before the next.

The ingress rounds commit the speed of the loaded ingress itself, port 7, which starts at 10G
and flips in each of its rounds. Its frame A goes to 25G egress 3, or as a multicast frame to
egresses 3 and 4, so at 10G its copy to egress 3 is stored first and at 25G its copy to egress 4
is read from the buffer. The COMMIT steps every cycle from 2 before to 2 after A's end at the
ingress (12 in the long form), when the stored copies' reads begin, and takes a few points
across A's reception and read. After A the port sends 65-byte frames to idle 25G egress 6 at its
new speed, and ingress 5 sends 1,518-byte frames to egress 3 beside A. Every copy must leave
good, no egress may run dry (the bound checkers' underrun assertion), and the counters must
match the model's.
"""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source
from common import station
from model import packets
from model import registers as reg
from speed_sweep import (COMMIT_AFTER_WRITES, arrival_cycles, check_launch, check_prefill,
                         outcome_summary, prefill_words)

CHANGING = (1, 2)
BYPASS_EGRESS = 3
THIRD_EGRESS = 4
BESIDE = 5
LOADED = {"cut": 0, "stored": 6}
GROUP = 0xE1060102
GROUP_PORTS = CHANGING + (THIRD_EGRESS,)
MTU = 9216
JUMBO_SIZES = (8100, 9216)
BYPASS_SIZE = 65
BYPASS_FRAMES = 60
BESIDE_SIZE = 1518
# Offsets of the COMMIT from A's event, by path, in CI and in the long form. A 25G to 10G copy's
# prefill of 369 words is in about 610 cycles after its SOF, and its read at 10G takes about
# 2,400 cycles more.
OFFSETS = {
    "cut": (-20, -3, 0, 5, 14, 600),
    "stored": (-6, 0, 8),
}
OFFSETS_LONG = {
    "cut": (-560, -200) + tuple(range(-20, 15)) + (120, 600, 1400, 2200),
    "stored": tuple(range(-8, 9)) + (90, 600, 1500),
}
# The ingress rounds: port 7 flips speed, and its A goes to egress 3 or to egresses 3 and 4.
# Offsets count from A's end at the ingress, every cycle near it and a few across its life.
CHANGING_INGRESS = 7
INGRESS_TARGET = 3
INGRESS_GROUP = 0xE1060207
INGRESS_GROUP_PORTS = (INGRESS_TARGET, THIRD_EGRESS)
INGRESS_BYPASS_EGRESS = 6
INGRESS_DENSE = tuple(range(-2, 3))
INGRESS_SPREAD = (-1800, 300)
INGRESS_DENSE_LONG = tuple(range(-12, 13))
INGRESS_SPREAD_LONG = (-1800, -400, 60, 300, 700, 1200)
SETTLE = 200


def round_plan(offsets, dense, spread):
    """(side, path, multicast, offset) of every round. Each egress path alternates direction
    from up, and each ingress offset is taken once in each direction, unicast in one and
    multicast in the other."""
    plan = []
    for path, values in offsets.items():
        for index, offset in enumerate(values):
            plan.append(("egress", path, index % 2 == 1, offset))
    ingress = [offset for offset in dense for _ in range(2)] + list(spread) * 2
    for index, offset in enumerate(ingress):
        plan.append(("ingress", "ingress", (index + index // 2) % 2 == 1, offset))
    return plan


def commit_speed(stimulus, ports, speed, commit):
    """One COMMIT that sets every port of ports to its new speed in cut-through mode."""
    for port in ports:
        stimulus.write(reg.port_reg(port, reg.PORT_CFG), speed[port] | (1 << 1),
                       cycle=commit - COMMIT_AFTER_WRITES)
        stimulus.change_speed_at_gap(port, speed[port], commit)
    stimulus.write(reg.COMMIT, 1, cycle=commit)


def egress_round(stimulus, rng, speed, cycle, tag, path, multicast, offset):
    """A round that flips egresses 1 and 2; returns its record, the next cycle and tag."""
    ingress = LOADED[path]
    size = rng.randrange(JUMBO_SIZES[0], JUMBO_SIZES[1] + 1)
    prefill_in = arrival_cycles(prefill_words(MTU, 10) - 1, SPEED_25G)
    event = prefill_in if path == "cut" else frame_cycles(size, SPEED_25G)
    start = cycle + max(0, COMMIT_AFTER_WRITES - (event + offset))
    commit = start + event + offset
    up = speed[CHANGING[0]] == SPEED_10G

    # The loaded ingress: A, then the bypass load
    due = start
    if multicast:
        data = packets.multicast_frame(GROUP, source(ingress), size, tag)
    else:
        data = packets.test_frame(station(CHANGING[0]), source(ingress), size, tag)
    first = stimulus.frame(ingress, due, data, lane=rng.choice((0, 8)))
    tag += 1
    due += frame_cycles(size, SPEED_25G)
    for _ in range(BYPASS_FRAMES):
        data = packets.test_frame(station(BYPASS_EGRESS), source(ingress, 1), BYPASS_SIZE, tag)
        stimulus.frame(ingress, due, data, lane=rng.choice((0, 8)))
        tag += 1
        due += frame_cycles(BYPASS_SIZE, SPEED_25G)

    # Other streams to the same egresses. A stored A asks for its egresses only once it is
    # whole, and before that the fast path may take them, so these follow its end.
    beside = start + (event + 30 if path == "stored" else 100)
    for index, egress in enumerate(CHANGING):
        data = packets.test_frame(station(egress), source(BESIDE), BESIDE_SIZE, tag)
        stimulus.frame(BESIDE, beside + index * 400 + rng.randrange(50), data,
                       lane=rng.choice((0, 8)))
        tag += 1

    for port in CHANGING:
        speed[port] = 1 - speed[port]
    commit_speed(stimulus, CHANGING, speed, commit)

    # Every copy gone, and A's pages free for the next round's admission. The next round waits
    # as long as A would take at 10G even when it left at 25G, because the model takes a copy's
    # time on the wire from its egress speed at SOF and would otherwise find the egress busy
    # for the next A's fast-path copies.
    end = (start + event + frame_cycles(size, SPEED_10G)
           + frame_cycles(BESIDE_SIZE, SPEED_10G))
    record = {"side": "egress", "path": path, "multicast": multicast, "offset": offset,
              "frame": first, "up": up}
    return record, max(due, commit, end) + SETTLE, tag


def ingress_round(stimulus, rng, speed, cycle, tag, multicast, offset):
    """A round that flips ingress 7; returns its record, the next cycle and tag."""
    ingress = CHANGING_INGRESS
    size = rng.randrange(JUMBO_SIZES[0], JUMBO_SIZES[1] + 1)
    old = speed[ingress]
    new = 1 - old
    event = frame_cycles(size, old)
    start = cycle + max(0, COMMIT_AFTER_WRITES - (event + offset))
    commit = start + event + offset

    # A at the old speed, then 65-byte frames at the new speed once the COMMIT is in force
    if multicast:
        data = packets.multicast_frame(INGRESS_GROUP, source(ingress), size, tag)
    else:
        data = packets.test_frame(station(INGRESS_TARGET), source(ingress), size, tag)
    first = stimulus.frame(ingress, start, data, lane=rng.choice((0, 8)))
    tag += 1
    due = max(start + event, commit + COMMIT_AFTER_WRITES)
    for _ in range(BYPASS_FRAMES):
        data = packets.test_frame(station(INGRESS_BYPASS_EGRESS), source(ingress, 1),
                                  BYPASS_SIZE, tag)
        stimulus.frame(ingress, due, data, lane=rng.choice((0, 8)))
        tag += 1
        due += frame_cycles(BYPASS_SIZE, new)

    # Another stream to egress 3 beside A: after A's end when A is stored first, so that A's
    # copy has asked for the egress, and while A's fast-path copy is on the wire otherwise.
    # Before its end a stored A is not yet eligible, and the fast path may take the egress.
    beside = start + event + 30 if old == SPEED_10G else start + event - 200
    data = packets.test_frame(station(INGRESS_TARGET), source(BESIDE), BESIDE_SIZE, tag)
    stimulus.frame(BESIDE, beside + rng.randrange(20), data, lane=rng.choice((0, 8)))
    tag += 1

    speed[ingress] = new
    commit_speed(stimulus, (ingress,), speed, commit)

    # A's copies are read at 10G at the slowest, once it is whole
    end = start + event + frame_cycles(size, SPEED_10G) + frame_cycles(BESIDE_SIZE, SPEED_10G)
    record = {"side": "ingress", "path": "ingress", "multicast": multicast, "offset": offset,
              "frame": first, "up": old == SPEED_10G}
    return record, max(due, commit, end) + SETTLE, tag


def build(seed, ports=8):
    return build_plan(seed, ports, round_plan(OFFSETS, INGRESS_DENSE, INGRESS_SPREAD),
                      INGRESS_DENSE)


def build_long(seed):
    return build_plan(seed, 8, round_plan(OFFSETS_LONG, INGRESS_DENSE_LONG,
                                          INGRESS_SPREAD_LONG), INGRESS_DENSE_LONG)


def build_plan(seed, ports, plan, dense):
    speeds = {port: SPEED_10G for port in CHANGING + (THIRD_EGRESS, CHANGING_INGRESS)}
    stimulus, rng = new_case("speed_jumbo_sweep", ports, seed, speeds)
    per_port = {LOADED["stored"]: {"cut": 0}}
    configure(stimulus, mtu=MTU, per_port=per_port)
    for port in range(ports):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.mc_insert(1, GROUP, sum(1 << port for port in GROUP_PORTS))
    stimulus.mc_insert(1, INGRESS_GROUP, sum(1 << port for port in INGRESS_GROUP_PORTS))
    stimulus.notes["speed_rule"] = True
    stimulus.notes["error_limit"] = 1000
    stimulus.go()

    speed = {port: SPEED_10G for port in CHANGING + (CHANGING_INGRESS,)}
    rounds = []
    tag = 0
    cycle = 60
    for side, path, multicast, offset in plan:
        if side == "egress":
            record, cycle, tag = egress_round(stimulus, rng, speed, cycle, tag, path, multicast,
                                              offset)
        else:
            record, cycle, tag = ingress_round(stimulus, rng, speed, cycle, tag, multicast,
                                               offset)
        rounds.append(record)
    stimulus.notes["rounds"] = rounds
    stimulus.notes["dense"] = list(dense)
    stimulus.notes["max_cycles"] = cycle + 20000
    stimulus.read_counters(range(stimulus.num_ports + 1),
                           COUNTERS + ("tx_cut", "tx_stored", "speed_hold", "drop_admission"),
                           cycle=cycle)
    stimulus.drain = 3000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every round's A copies left, none before its prefill at its leaving speed, fast-path
    copies at a new speed kept the launch rule, and the sweep reached each kind of copy."""
    rounds = scenario["notes"]["rounds"]
    left = {}
    for copy, frame in matcher.matched:
        left.setdefault(copy.frame_id, []).append((copy, frame))
    kinds = {}
    reached = {}
    for trial in rounds:
        copies = left.get(trial["frame"], [])
        if trial["side"] == "egress":
            wanted = len(GROUP_PORTS) if trial["multicast"] else 1
        else:
            wanted = len(INGRESS_GROUP_PORTS) if trial["multicast"] else 1
        good = [frame for _, frame in copies if not frame.error]
        tally.check("jumbo", len(good) == wanted, f"{trial['side']} round at offset "
                    f"{trial['offset']} ({trial['path']}, "
                    f"{'multicast' if trial['multicast'] else 'unicast'}, "
                    f"{'up' if trial['up'] else 'down'}): frame {trial['frame']} left good "
                    f"{len(good)} times of {wanted}")
        for copy, _ in copies:
            kind = getattr(copy, "speed_kind", "unchanged")
            kinds[kind] = kinds.get(kind, 0) + 1
        if trial["side"] == "ingress":
            reached.setdefault(trial["up"], set()).add(trial["offset"])
    for up in (True, False):
        missing = sorted(set(scenario["notes"]["dense"]) - reached.get(up, set()))
        tally.check("sweep", not missing, f"ingress {'up' if up else 'down'}: no round at "
                    f"offsets {missing} from A's end")
    check_launch(tally, matcher)
    check_prefill(tally, expected, log, matcher, scenario)
    counts = outcome_summary(expected)
    print("speed rule outcomes: " + ", ".join(f"{kind} {outcome} {count}" for
                                             (kind, outcome), count in sorted(counts.items())))
    print(f"rounds {len(rounds)}, kinds of jumbo copies A: {kinds}")
    # Every ingress of the egress rounds runs at 25G, so a raised egress gives a buffered copy
    # and the kind "raised" (a 10G frame's copy) is not reached here
    for kind in ("buffered", "stored-kept", "fast"):
        tally.check("sweep", kinds.get(kind, 0) > 0, f"no jumbo copy A of kind {kind}")
