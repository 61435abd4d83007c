"""Port stops timed against one moment of the traffic, and the outcome of every copy at the pins."""

import struct

from common import configure, new_case, SPEED_10G, source, station, unicast_entries
from model import packets
from model import registers as reg

CONTROL = {"soft": 0x3, "disable": 0x0}
COUNTED = ("rx_frames", "tx_frames", "tx_stomped", "drop_code", "drop_disabled",
           "drop_admission")
# Counter 24, copies discarded at a stopped egress, which the model's counter list lacks
DROP_STOPPED = 24
# A stop or restart written in cycle w is in force from w + 2
IN_FORCE = 2
# A frame whose /S/ comes this many cycles or more before the stop has its forwarding decision
# taken (the latest decision cycle is 9, one more for a wait at the table copy)
DECIDED = 12
# A copy for a restarted port may be sent or dropped when its frame's /S/ falls this close to the
# restart, before and after (the interface's window)
RESTART_BEFORE = 24
RESTART_AFTER = 4
# Cycles from the issue of the restart write to the restart cycle, the first in which the port
# runs again, on an idle bus
RESTART_CYCLE = 2
# Offset of the tag that test frames carry right after their EtherType
TAG_OFFSET = 14


def new_stop_case(name, seed, mtu=None):
    """Ports 0 to 3 at 25G and 4 to 7 at 10G, every station known, learning off."""
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case(name, 8, seed, speeds)
    stimulus.notes["strict_restart"] = True
    stimulus.notes["stop_rule"] = True
    stimulus.notes["stops"] = []
    configure(stimulus, mtu=mtu)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.go()
    return stimulus, rng


def send(stimulus, ingress, egress, size, cycle, lane=-1, index=0):
    """A test frame whose tag is its own identifier, so every capture names its frame."""
    tag = len(stimulus.frames) + len(stimulus.injects)
    data = packets.test_frame(station(egress), source(ingress, index), size, tag)
    return stimulus.frame(ingress, cycle, data, lane=lane)


def inject(stimulus, egress, size, cycle):
    tag = len(stimulus.frames) + len(stimulus.injects)
    body = packets.test_frame(station(egress), source(stimulus.num_ports), size, tag)[:-4]
    return stimulus.inject(cycle, 1 << egress, body)


def stop_port(stimulus, port, kind, at, length, role, other, edge=False):
    """Stop a port at a cycle and restart it length cycles later. The frames that the caller
    adds to the probes of the returned stop are sent after the restart and must all leave whole.
    The first probe reaches the stopped port a cycle after its restart cycle, or with edge set
    in the restart cycle itself, the first in which the port runs again."""
    control = reg.port_reg(port, reg.PORT_CTRL)
    stimulus.write(control, CONTROL[kind], cycle=at)
    stimulus.write(control, 0x1, cycle=at + length)
    first = send(stimulus, port, other, 64, at + length + RESTART_CYCLE + int(not edge))
    stop = {"port": port, "kind": kind, "role": role, "at": at, "length": length,
            "probes": [first]}
    stimulus.notes["stops"].append(stop)
    return stop


def drop_stopped_reg(port):
    return reg.CNT_BASE + port * reg.CNT_STRIDE + DROP_STOPPED * 8


def read_counters(stimulus, cycle):
    stimulus.read_counters(range(stimulus.num_ports + 1), COUNTED, cycle=cycle)
    for port in range(stimulus.num_ports):
        stimulus.read(drop_stopped_reg(port), check=False)
        stimulus.read(drop_stopped_reg(port) + 4, check=False)


def frame_tag(data):
    if len(data) < TAG_OFFSET + 4:
        return None
    return struct.unpack_from(">I", data, TAG_OFFSET)[0]


def stop_windows(log, stops):
    """(port, role, stop cycle, restart cycle) of each stop, from the write cycles at the pins."""
    writes = {}
    for index, (issue, done, address, data, _) in enumerate(log.writes):
        if not reg.PORT_BASE <= address < reg.CNT_BASE:
            continue
        port, offset = divmod(address - reg.PORT_BASE, reg.PORT_STRIDE)
        if offset != reg.PORT_CTRL:
            continue
        taken = log.write_taken[index] if index < len(log.write_taken) else None
        writes.setdefault(port, []).append(taken if taken is not None else done - 2)
    windows = []
    used = {}
    for stop in stops:
        port = stop["port"]
        position = used.get(port, 0)
        used[port] = position + 2
        cycles = writes.get(port, [])[position:position + 2]
        if len(cycles) == 2:
            windows.append((port, stop, cycles[0] + IN_FORCE, cycles[1] + IN_FORCE))
        else:
            windows.append((port, stop, None, None))
    return windows


def copies_of(expected, ident, num_ports, ignored=False):
    """Ethernet egresses that the model's forwarding decision gives a frame. With ignored set,
    a frame that the model takes as arriving on a stopped port gets the station its DA names,
    since every frame of these cases goes to one known station."""
    result = expected.results.get(ident)
    if result is not None and result.get("ignored") and ignored:
        data = bytes.fromhex(expected.frames[ident]["data"])
        return {port for port in range(num_ports)
                if data[:6] == packets.mac_bytes(station(port))}
    if result is None or result.get("ignored") or result["decision"]["drop"]:
        return set()
    return {port for port in range(num_ports) if (result["decision"]["map"] >> port) & 1}


def check_stops(tally, expected, log, matcher, scenario):
    """Every copy leaves whole and good, leaves stomped or cut, or is dropped or discarded and
    counted. A stopped egress sends nothing, and no copy queued for it before the restart leaves
    after it. A frame cut by its ingress's stop never leaves good. The probes after each restart
    all leave whole."""
    num_ports = scenario["num_ports"]
    stops = scenario["notes"]["stops"]
    windows = stop_windows(log, stops)
    for port, stop, begin, end in windows:
        tally.check("stop", begin is not None, f"port {port}: stop at {stop['at']} has no "
                    "pair of PORT_CTRL writes in the log")
    windows = [window for window in windows if window[2] is not None]

    # Captures by frame and egress
    captured = {}
    unnamed = {}
    for frame in log.tx:
        ident = frame_tag(frame.data)
        if ident is None or ident not in expected.frames and ident not in expected.injects:
            unnamed[frame.port] = unnamed.get(frame.port, 0) + 1
            continue
        captured.setdefault((ident, frame.port), []).append(frame)
    for (ident, port), frames in captured.items():
        tally.check("once", len(frames) == 1, f"frame {ident} left port {port} {len(frames)} "
                    f"times, at {[frame.cycle for frame in frames]}")

    # Each frame's copies: sure to exist, or existing only on one side of a stop edge
    sure = {}
    unsure = {}
    sofs = {ident: sof for ident, (_, sof, _) in log.rx.items()}
    for ident, (ingress, sof, _) in log.rx.items():
        ports = copies_of(expected, ident, num_ports)
        edge = False
        for port, stop, begin, end in windows:
            if port != ingress:
                continue
            if begin - DECIDED <= sof <= begin or end - 2 <= sof <= end:
                edge = True
            if begin < sof < end - 2:
                ports = set()
        for egress in range(num_ports):
            if (ident, egress) in captured and egress not in ports and not edge:
                tally.check("copies", False, f"frame {ident} from port {ingress} left port "
                            f"{egress}, which its forwarding decision does not name")
        if edge:
            unsure[ingress] = unsure.get(ingress, 0) + len(copies_of(expected, ident, num_ports,
                                                                     ignored=True))
        else:
            sure[ingress] = sure.get(ingress, 0) + len(ports)
    for ident, accept in log.injects.items():
        record = expected.injects[ident]
        ports = {port for port in range(num_ports) if (record["map"] >> port) & 1}
        sure[num_ports] = sure.get(num_ports, 0) + len(ports)

    # Nothing queued before a stop leaves after the restart
    for port, stop, begin, end in windows:
        for frame in log.tx:
            ident = frame_tag(frame.data)
            sof = sofs.get(ident, log.injects.get(ident))
            if sof is None:
                continue
            ingress = log.rx[ident][0] if ident in log.rx else num_ports
            if frame.port == port and begin < frame.cycle < end:
                tally.check("stale", False, f"port {port} sent frame {ident} at {frame.cycle} "
                            f"while stopped from {begin} to {end}")
            if frame.port == port and frame.cycle > end and sof < end - RESTART_BEFORE:
                tally.check("stale", False, f"frame {ident} from port {ingress}, /S/ in at "
                            f"{sof}, left port {port} at {frame.cycle} after its stop from "
                            f"{begin} to {end}")
            if ingress == port and sof < begin < log.rx_end.get(ident, sof) and \
                    not (frame.error or frame.broken):
                tally.check("stale", False, f"frame {ident}, arriving on port {port} when it "
                            f"stopped at {begin}, left port {frame.port} at {frame.cycle} "
                            "with a good FCS")
        tally.check("stale", True)

    # The probes after each restart all leave whole. A probe that reached its port before the
    # restart cycle is left to the model, which takes it as ignored.
    for port, stop, begin, end in windows:
        for ident in stop["probes"]:
            if ident in sofs and sofs[ident] < end:
                continue
            ports = copies_of(expected, ident, num_ports) if ident in log.rx else set()
            if ident in expected.injects:
                ports = {egress for egress in range(num_ports)
                         if (expected.injects[ident]["map"] >> egress) & 1}
            tally.check("restart", bool(ports), f"probe {ident} after the restart of port "
                        f"{port} at {end} was not forwarded")
            for egress in ports:
                frames = captured.get((ident, egress), [])
                tally.check("restart", any(not (frame.error or frame.broken) for frame in frames),
                            f"probe {ident} after the restart of port {port} at {end} did not "
                            f"leave port {egress} whole")

    # Copies counted: seen on the wire, dropped at a queue head and counted at the ingress, or
    # discarded at the egress and counted there. Which of the two counters takes a copy that
    # was not sent does not show at the pins, so their sum is checked.
    counters = {}
    for low, high in zip(log.reads[0::2], log.reads[1::2]):
        if reg.CNT_BASE <= low[2] < reg.CNT_BASE + 0x4000 and high[2] == low[2] + 4:
            port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
            name = "drop_stopped" if offset // 8 == DROP_STOPPED else reg.COUNTERS[offset // 8]
            counters[(port, name)] = low[3] | (high[3] << 32)
    stopped = 0
    for port in range(num_ports):
        value = counters.get((port, "drop_stopped"))
        tally.check("count", value is not None, f"no read of port {port} drop_stopped")
        stopped += value or 0
    for port in range(num_ports + 1):
        admission = counters.get((port, "drop_admission"))
        tally.check("count", admission == 0, f"port {port} drop_admission reads {admission}, "
                    "and this case leaves room")
    slack = sum(unnamed.values())
    total = {"sure": 0, "unsure": 0, "seen": slack, "dropped": 0}
    for ingress in range(num_ports + 1):
        seen = sum(1 for (ident, _), frames in captured.items()
                   if (log.rx[ident][0] if ident in log.rx else num_ports) == ingress)
        dropped = counters.get((ingress, "drop_disabled"))
        if dropped is None:
            tally.check("count", False, f"no read of port {ingress} drop_disabled")
            continue
        low = sure.get(ingress, 0)
        high = low + unsure.get(ingress, 0)
        total["sure"] += low
        total["unsure"] += unsure.get(ingress, 0)
        total["seen"] += seen
        total["dropped"] += dropped
        print(f"ingress {ingress}: {low} copies sure and {high - low} unsure, {seen} seen on the "
              f"wire, {dropped} counted as drop_disabled")
        # A capture too short to carry its tag is owed to some ingress, so a port whose egresses
        # saw one is checked only from below
        ports_fed = {egress for (ident, egress) in captured
                     if (log.rx[ident][0] if ident in log.rx else num_ports) == ingress}
        ceiling = high + (slack if ports_fed & set(unnamed) else 0)
        tally.check("count-ingress", seen + dropped <= ceiling,
                    f"ingress {ingress}: {seen} copies seen and {dropped} counted as "
                    f"drop_disabled, above the {high} copies decided")
    low = total["sure"]
    high = low + total["unsure"]
    counted = total["seen"] + total["dropped"] + stopped
    print(f"stops: {len(windows)}, copies {low} sure and {total['unsure']} unsure, "
          f"{total['seen']} seen ({slack} too short to name), {total['dropped']} counted as "
          f"drop_disabled and {stopped} as drop_stopped")
    tally.check("count", low <= counted <= high,
                f"{total['seen']} copies seen, {total['dropped']} counted as drop_disabled and "
                f"{stopped} as drop_stopped, {counted} in all, against {low} to {high} copies "
                "decided")
