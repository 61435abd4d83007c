"""A port disabled while a frame arrives on it, whose copies end stomped or are dropped."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import ethernet as eth
from model import packets
from model import registers as reg

GROUP = 0xE1000020
# Ingress, egress of its speed (on the fast path) and a faster egress (stored first)
PATHS = ((0, 1, None), (4, 6, 2))
SIZE = 1518
# Cycles after SOF of the disable write, well inside the long frame at either speed
DISABLE_AT = 60
DISABLED_FOR = 900
REPEATS = 2
# A 25G port that keeps the stored egress busy, so the good frame's copy is still queued at
# the stop and must be dropped at its queue head
BUSY_PORT = 3
BUSY_SIZE = 9000
BUSY_LEAD = 300


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("port_disable_rx", 8, seed, speeds)
    configure(stimulus, mtu=9216)
    for ingress, same, other in PATHS:
        stimulus.mc_insert(1, GROUP + ingress, (1 << same) | (1 << (other or same)))
        if other is not None:
            stimulus.uc_insert(1, packets.mac_bytes(station(other)), other)
    stimulus.go()

    tag = 0
    cycle = 20
    victims = []
    queued = []
    for _ in range(REPEATS):
        for ingress, _, other in PATHS:
            speed = stimulus.pcs[ingress]["speed"]
            group = GROUP + ingress
            if other is not None:
                data = packets.test_frame(station(other), source(BUSY_PORT), BUSY_SIZE, tag)
                stimulus.frame(BUSY_PORT, cycle + BUSY_LEAD, data)
                tag += 1
                queued.append(tag)
            # A good frame first, then the one cut by the disable
            for _ in range(2):
                data = packets.multicast_frame(group, source(ingress), SIZE, tag)
                stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
                tag += 1
                cycle += frame_cycles(SIZE, speed) + 200
            victims.append(tag - 1)
            control = reg.port_reg(ingress, reg.PORT_CTRL)
            cycle -= frame_cycles(SIZE, speed) + 200
            stimulus.write(control, 0x0, cycle=cycle + DISABLE_AT)
            # Frames that arrive while the port is disabled are ignored and not counted
            for size in (64, 300):
                data = packets.multicast_frame(group, source(ingress), size, tag)
                stimulus.frame(ingress, cycle + frame_cycles(SIZE, speed) + 100, data)
                tag += 1
            stimulus.write(control, 0x1, cycle=cycle + DISABLED_FOR + frame_cycles(SIZE, speed))
            cycle += DISABLED_FOR + frame_cycles(SIZE, speed) + 300
            # Frames after the restart are forwarded normally
            for size in (64, 700):
                data = packets.multicast_frame(group, source(ingress), size, tag)
                stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
                tag += 1
                cycle += frame_cycles(size, speed) + 200
    stimulus.notes["disabled_in_frame"] = victims
    stimulus.notes["queued_at_stop"] = queued
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("drop_disabled",),
                           cycle=cycle + 3000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The frame cut by the disable: its copy to the egress of the same speed was on the wire,
    so it must leave stomped, and its copy to the other speed was still buffered and must never
    leave. The good frame before it, whose stored copy still waited behind the busy egress at
    the stop, loses that copy, counted as CNT_DROP_DISABLED of the ingress."""
    victims = scenario["notes"]["disabled_in_frame"]
    sent = {}
    for frame in log.tx:
        sent.setdefault(frame.port, []).append(frame)
    for ident in victims:
        ingress, sof, _ = log.rx[ident]
        same, other = next((path[1], path[2]) for path in PATHS if path[0] == ingress)
        record = expected.frames[ident]
        head = bytes.fromhex(record["data"])[:100]
        stops = [start for port, start, _ in expected.stopped if port == ingress and start > sof]
        tally.check("disable-victim", bool(stops) and stops[0] < log.rx_end.get(ident, 0),
                    f"frame {ident}: the disable did not land inside the frame")
        copies = [frame for frame in sent.get(same, []) if frame.data[:100] == head]
        tally.check("disable-victim", len(copies) == 1 and copies[0].error,
                    f"frame {ident}: {len(copies)} copies on port {same}, expected one stomped "
                    f"copy, seen ends {[frame.end for frame in copies]}")
        # The copy cannot have all its bytes, so it ends early with /E/ in lane 0, /T/ in lane 1.
        # The interface does not say whether an inverted FCS of the bytes sent comes first.
        body = bytes.fromhex(record["data"])
        for frame in copies:
            early = (frame.lane + 8 + len(frame.data)) % 16 == 0 and frame.end == 1
            sent_bytes = body.startswith(frame.data) or (
                body.startswith(frame.data[:-4]) and frame.data == eth.stomp(frame.data[:-4]))
            tally.check("disable-victim", early and sent_bytes,
                        f"frame {ident}: copy on port {same} of {len(frame.data)} bytes from lane "
                        f"{frame.lane}, end {frame.end}, the frame's own bytes: {sent_bytes}")
        if other is None:
            continue
        late = [frame for frame in sent.get(other, []) if frame.data[:100] == head]
        tally.check("disable-victim", not late, f"frame {ident}: {len(late)} copies left port "
                    f"{other} from the buffer")

    for ident in scenario["notes"]["queued_at_stop"]:
        ingress, _, _ = log.rx[ident]
        other = next(path[2] for path in PATHS if path[0] == ingress)
        head = bytes.fromhex(expected.frames[ident]["data"])[:100]
        late = [frame for frame in sent.get(other, []) if frame.data[:100] == head]
        tally.check("disable-queued", not late, f"frame {ident}: its copy queued for port "
                    f"{other} before the stop left at {[frame.cycle for frame in late]}")
    dropped = {}
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        if reg.COUNTERS[offset // 8] == "drop_disabled":
            dropped[port] = low[3] | (high[3] << 32)
    # Each stop drops two queued copies at their heads: the good frame's copy that waits behind
    # the busy egress, and the stored copy of the frame in progress, queued at its decision
    for ingress, _, other in PATHS:
        wanted = 2 * REPEATS if other is not None else 0
        tally.check("disable-queued", dropped.get(ingress) == wanted,
                    f"port {ingress} drop_disabled reads {dropped.get(ingress)}, expected {wanted}")
