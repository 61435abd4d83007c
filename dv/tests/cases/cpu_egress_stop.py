"""Stops of the CPU port (soft reset or disable) at every phase of the life of copies to the CPU,
and the first accesses after each restart.

Each episode sends copies to the CPU from three ingresses (a 1,518-byte frame at 25G, a 256-byte
frame at 10G and a 64-byte frame at 25G) and injects one 600-byte frame, then stops the CPU port
at a swept offset from the first frame's /S/, which steps across its reception, its wait for the
CPU egress, its transfer into the CPU egress FIFO and its delivery on m_axis. Some episodes have
the CPU take beats in only 30% of cycles, so frames sit in the FIFO or halfway out. Every copy
to the CPU must reach it or be counted once, as CNT_DROP_DISABLED of its ingress when it was
still queued or as CNT_DROP_STOPPED of the CPU port when the stop caught it on its way into the
CPU egress. Right after each restart a register read, an inject and, five cycles on, a frame to
the CPU must all be served.
"""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets
from model import registers as reg
from stop_common import CONTROL, DROP_STOPPED, IN_FORCE, RESTART_AFTER, RESTART_BEFORE

SENDERS = ((0, 1518, 0), (4, 256, 5), (1, 64, 100))
INJECT_EGRESS = 2
INJECT_SIZE = 600
PROBE_INGRESS = 3
OFFSETS = tuple(range(0, 430, 9))
STOP_LENGTHS = (16, 120)
SLOW_READY = 30
PERIOD = 760
COUNTED = ("rx_frames", "tx_frames", "drop_disabled", "drop_cpu_limit", "drop_admission")


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("cpu_egress_stop", ports, seed, speeds)
    stimulus.notes["strict_restart"] = True
    stimulus.notes["stop_rule"] = True
    configure(stimulus)
    cpu = stimulus.num_ports
    unicast_entries(stimulus, range(cpu + 1))
    stimulus.go()

    control = reg.port_reg(cpu, reg.PORT_CTRL)
    stops = []
    start = 40
    tag = 0
    for index, offset in enumerate(OFFSETS):
        kind = ("soft", "disable")[index % 2]
        length = STOP_LENGTHS[(index // 2) % 2]
        slow = index % 3 == 2
        at = start + offset
        restart = at + length + IN_FORCE
        stimulus.cpu_ready(SLOW_READY if slow else 100, cycle=start)

        # Copies to the CPU, none with its /S/ where the interface lets a restart go either way
        for ingress, size, delay in SENDERS:
            cycle = start + delay
            if restart - RESTART_BEFORE - 2 <= cycle <= restart + RESTART_AFTER + 2:
                cycle = restart + RESTART_AFTER + 3
            data = packets.test_frame(station(cpu), source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
        body = packets.test_frame(station(INJECT_EGRESS), source(cpu), INJECT_SIZE, tag)[:-4]
        stimulus.inject(max(start, at - 60 + rng.randrange(60)), 1 << INJECT_EGRESS, body)
        tag += 1

        # The stop, then the first accesses after the restart
        stimulus.write(control, CONTROL[kind], cycle=at)
        stimulus.write(control, 0x1, cycle=at + length)
        stimulus.read(control, cycle=at + length + 1)
        body = packets.test_frame(station(INJECT_EGRESS), source(cpu), 128, tag)[:-4]
        probe_inject = stimulus.inject(restart, 1 << INJECT_EGRESS, body)
        tag += 1
        data = packets.test_frame(station(cpu), source(PROBE_INGRESS), 128, tag)
        probe = stimulus.frame(PROBE_INGRESS, restart + RESTART_AFTER + 1, data)
        tag += 1
        stops.append({"kind": kind, "offset": offset, "length": length, "slow": slow,
                      "probe": probe, "probe_inject": probe_inject})
        start += PERIOD + frame_cycles(1518, SPEED_10G) * slow
    stimulus.cpu_ready(100, cycle=start)
    stimulus.notes["stops"] = stops
    stimulus.read_counters(range(cpu + 1), COUNTED, cycle=start + 3000)
    stopped = reg.CNT_BASE + cpu * reg.CNT_STRIDE + DROP_STOPPED * 8
    stimulus.read(stopped, check=False)
    stimulus.read(stopped + 4, check=False)
    stimulus.read(reg.INJECT_DROPS, check=False)
    stimulus.drain = 2000
    return stimulus


def stop_windows(log, cpu):
    """(stop cycle, restart cycle, restart write's response) of each stop of the CPU port."""
    writes = []
    for index, (issue, done, address, data, _) in enumerate(log.writes):
        if address != reg.port_reg(cpu, reg.PORT_CTRL):
            continue
        taken = log.write_taken[index] if index < len(log.write_taken) else None
        writes.append(((done - 2) if taken is None else taken, done, data))
    windows = []
    for stop, restart in zip(writes[0::2], writes[1::2]):
        windows.append((stop[0] + IN_FORCE, restart[0] + IN_FORCE, restart[1]))
    return windows


def counter_values(log):
    values = {}
    for low, high in zip(log.reads, log.reads[1:]):
        if reg.CNT_BASE <= low[2] < reg.CNT_BASE + 0x4000 and high[2] == low[2] + 4 \
                and (low[2] - reg.CNT_BASE) % 8 == 0:
            port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
            name = "drop_stopped" if offset // 8 == DROP_STOPPED else reg.COUNTERS[offset // 8]
            values[(port, name)] = low[3] | (high[3] << 32)
    return values


def check(tally, expected, log, matcher, scenario):
    """Every copy to the CPU is delivered or counted once, nothing enters the stream while the
    port is stopped, injects are delivered or counted, and the first accesses after each
    restart are served."""
    cpu = scenario["num_ports"]
    stops = scenario["notes"]["stops"]
    windows = stop_windows(log, cpu)
    tally.check("stop", len(windows) == len(stops), f"{len(windows)} stop and restart pairs in "
                f"the log for {len(stops)} stops")
    counters = counter_values(log)

    # Frames on m_axis, by their tag
    delivered = {}
    for beats in log.cpu_frames():
        if len(beats) < 3 or beats[0][1] >> 127 and len(beats) == 1:
            continue
        body = beats[1][1].to_bytes(16, "little") + beats[2][1].to_bytes(16, "little")
        tag = int.from_bytes(body[14:18], "big")
        delivered.setdefault(tag, []).append(beats[0][0])
    for tag, cycles in delivered.items():
        tally.check("once", len(cycles) == 1, f"frame {tag} reached the CPU {len(cycles)} times")

    # A copy is stored whole before its transfer, so a frame whose end at its ingress comes
    # after a stop was not complete in the CPU egress FIFO at the stop and may not enter the
    # stream before the restart
    for begin, end, _ in windows:
        for tag, cycles in delivered.items():
            finished = log.rx_end.get(tag)
            if finished is not None and finished >= begin and begin <= cycles[0] < end:
                tally.check("stopped-stream", False, f"frame {tag}, whole at its ingress at "
                            f"{finished}, started on m_axis at {cycles[0]} while the CPU port "
                            f"was stopped from {begin} to {end}")
        tally.check("stopped-stream", True)

    # Injects: none taken while stopped, and each delivered or counted once
    accepted = log.injects
    for begin, end, _ in windows:
        inside = [cycle for cycle in accepted.values() if begin <= cycle < end]
        tally.check("inject-stopped", not inside, f"inject headers taken at {inside} while the "
                    f"CPU port was stopped from {begin} to {end}")
    sent = {}
    for frame in log.tx:
        if len(frame.data) >= 18 and not frame.error:
            sent.setdefault(int.from_bytes(frame.data[14:18], "big"), []).append(frame)
    inject_sent = sum(1 for ident in accepted if ident in sent)
    inject_drops = [read[3] for read in log.reads if read[2] == reg.INJECT_DROPS]
    dropped_here = counters.get((cpu, "drop_disabled"))
    tally.check("inject-count", bool(inject_drops) and dropped_here is not None,
                "INJECT_DROPS or the CPU port's drop_disabled was not read")
    if inject_drops and dropped_here is not None:
        # A packet cut by the stop counts in INJECT_DROPS, and a whole one whose copy was still
        # queued counts as drop_disabled of the CPU port. Whether the copy of a packet cut by
        # the stop was queued too, and so counts in both, is not stated, so each unsent inject
        # must be counted at least once and neither counter may pass their number.
        unsent = len(accepted) - inject_sent
        tally.check("inject-count", max(inject_drops[-1], dropped_here) <= unsent
                    <= inject_drops[-1] + dropped_here, f"{len(accepted)} injects taken, "
                    f"{inject_sent} sent: {unsent} unsent against {inject_drops[-1]} in "
                    f"INJECT_DROPS and {dropped_here} counted as drop_disabled of the CPU port")
        print(f"injects taken {len(accepted)}: {inject_sent} sent, {inject_drops[-1]} counted in "
              f"INJECT_DROPS, {dropped_here} counted as drop_disabled of the CPU port")

    # Copies to the CPU: each one delivered or counted once, a copy queued at a stop at its
    # ingress and one that reached the CPU egress while it was stopped at the CPU port
    offered = [copy for copy in expected.cpu_copies]
    got = sum(1 for copy in offered if copy.frame_id in delivered)
    disabled = 0
    for port in range(cpu):
        value = counters.get((port, "drop_disabled"))
        tally.check("count", value is not None, f"no read of port {port} drop_disabled")
        disabled += value or 0
        for name in ("drop_cpu_limit", "drop_admission"):
            tally.check("count", counters.get((port, name)) == 0, f"port {port} {name} reads "
                        f"{counters.get((port, name))}, and this case leaves room")
    stopped = counters.get((cpu, "drop_stopped"))
    tally.check("count", stopped is not None, "the CPU port's drop_stopped was not read")
    lost = len(offered) - got - disabled - (stopped or 0)
    print(f"stops {len(windows)}: copies to the CPU {len(offered)}, delivered {got}, counted as "
          f"drop_disabled {disabled} and as drop_stopped of the CPU port {stopped}, lost "
          f"uncounted {lost}")
    tally.check("count", lost == 0, f"{len(offered)} copies to the CPU, {got} delivered, "
                f"{disabled} counted as drop_disabled and {stopped} as drop_stopped of the "
                f"CPU port leave {lost} not counted")

    # First accesses after each restart
    for stop, (begin, end, done) in zip(stops, windows):
        reads = [read for read in log.reads if read[2] == reg.port_reg(cpu, reg.PORT_CTRL)
                 and read[0] >= done - 2]
        tally.check("restart", bool(reads) and reads[0][3] & 3 == 1 and reads[0][4] == 0,
                    f"read of the CPU port's PORT_CTRL after the restart at {end}: "
                    f"{reads[:1]}")
        probe = stop["probe"]
        tally.check("restart", probe in delivered, f"frame {probe} to the CPU, /S/ after the "
                    f"restart at {end}, never reached it")
        ident = stop["probe_inject"]
        taken = accepted.get(ident)
        tally.check("restart", taken is not None and taken >= end and ident in sent,
                    f"inject {ident} offered at the restart at {end}: taken at {taken}, "
                    f"{'sent' if ident in sent else 'never sent'}")
