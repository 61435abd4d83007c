"""Block reset in mid-traffic, with every row of the reset table checked at the pins cycle by
cycle around each release.

Three resets are asserted while frames arrive on every port, the CPU streams are busy and the
register bus is polling. Each holds rst_n low for a different number of cycles, and each lowers
rst_n inside a clock period, some hundreds of picoseconds after the edge. With r the first cycle
in which rst_n is high, the logic leaves reset in r + 2. The first register access after each
release is presented in r, r + 1 or r + 2 and must be taken in r + 2. The time base is read back
through a snapshot and a 1PPS capture, both computed from a time of exactly zero in r + 2.

Frames that cross the release, and frames whose /S/ is in r + 1 or r + 2, must be neither
forwarded nor counted, as a port ignores what it receives before init_done.

What the testbench does not show: the transmit word is judged only at its strobes, because the
outputs carry no meaning in other cycles; ready, tvalid, pps_out and the transmit words are
logged from the assertion to r + 23, and later cycles up to init_done are judged from the
handshakes, captures and CPU beats that the testbench records; a register access is never
presented while rst_n is low, because AXI4-Lite forbids it, so ready low in reset is seen as a
level only.
"""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station, \
    unicast_entries
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import RESET_CYCLES

SYNC_CYCLES = 2
PIN_WINDOW = 24
INCREMENT = (tb.INCR_NS_RESET << 32) | tb.INCR_FRAC_RESET
SPEEDS = {0: SPEED_25G, 1: SPEED_25G, 2: SPEED_10G, 3: SPEED_10G}

# Hold cycles, picoseconds from the edge to the fall of rst_n, cycle after r in which the
# first access is presented and its kind, cycle after r in which pps_in rises, the ports whose
# frames start in r + 1 and r + 2, the port whose frame starts before the assertion and the
# port whose frame starts inside the reset (both still arriving at r + 2), and the egress of
# the packet that waits on s_axis across the release, a 25G port as the port settings are not
# yet written when it is taken
ROUNDS = (
    (31, 1100, 0, "read", 3, (1, 3), (0, 2), 1),
    (53, 2700, 1, "write", 2, (2, 0), (3, 1), 0),
    (5, 300, 2, "read", 4, (3, 1), (2, 0), 1),
)
RESET_AT = 6600
TRAFFIC_START = 5400
PPS_ENABLE_AT = 5000
STEP_LEAD = 420
POLL_LEAD = 150
# A step to 999,999,600 ns puts a second start about 130 cycles later, so the 1PPS pulse of
# PPS_WIDTH cycles is high when rst_n falls
STEP_NS = 999_999_600
PPS_WIDTH = 0xFFFF
IGNORED_INDEX = 0x80
COUNTED = ("rx_frames", "rx_bytes", "drop_fcs", "drop_runt", "drop_oversize", "drop_code",
           "tx_frames")


def setup(stimulus):
    configure(stimulus)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.uc_insert(1, packets.mac_bytes(station(stimulus.num_ports)), stimulus.num_ports)


def background(stimulus, rng, start, end, tag):
    for ingress in range(stimulus.num_ports):
        speed = SPEEDS[ingress]
        cycle = start + rng.randrange(40)
        while True:
            size = rng.choice((64, 128, 256, 512))
            if cycle + frame_cycles(size, speed) >= end:
                break
            egress = stimulus.num_ports if rng.random() < 0.15 else ingress ^ 1
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((-1, 0, 8)))
            tag += 1
            cycle += frame_cycles(size, speed) + rng.randrange(60, 250)
    return tag


def release_after(base, reset_at, hold):
    return base + reset_at + hold


def place_reset(base, hold, starters, inside_port):
    """First reset cycle from RESET_AT on at which the start ports have their strobes in
    r + 1 and r + 2 and the frame inside the reset starts before r - 1."""
    for reset_at in range(RESET_AT, RESET_AT + 200):
        start = base + reset_at
        release = start + hold
        inside = tb.first_strobe(start + max(1, hold // 3), SPEEDS[inside_port])
        if (tb.pattern_valid(release + 1, SPEEDS[starters[0]])
                and tb.pattern_valid(release + 2, SPEEDS[starters[1]]) and inside + 1 < release):
            return reset_at
    raise ValueError("no reset cycle fits the strobe patterns")


def ignored_source(round_index, role, port):
    return source(port, IGNORED_INDEX + 4 * round_index + role)


def counter_reads(stimulus, skip_port):
    count = 0
    for port in range(stimulus.num_ports + 1):
        for name in COUNTED:
            if port == stimulus.num_ports and name != "tx_frames":
                continue
            if port == skip_port and name == "tx_frames":
                continue
            address = reg.counter_reg(port, name)
            stimulus.read(address, check=False)
            stimulus.read(address + 4, check=False)
            count += 2
    return count


def build(seed):
    stimulus, rng = new_case("reset_release_cycle", 4, seed, SPEEDS)
    cpu = stimulus.num_ports
    plan = []
    counter_count = 0
    base = RESET_CYCLES
    tag = 0
    setup(stimulus)
    skip_port = None

    for index, (hold, offset, access_at, access, pps_at, starters, carriers, waiting) in \
            enumerate(ROUNDS):
        reset_at = place_reset(base, hold, starters, carriers[1])
        start = base + reset_at
        release = start + hold

        # Traffic, both CPU streams busy and a 1PPS pulse high at the assertion
        stimulus.write(reg.TB_PPS_CTRL, (PPS_WIDTH << 16) | 1, cycle=PPS_ENABLE_AT)
        tag = background(stimulus, rng, TRAFFIC_START, reset_at - 300, tag)
        stimulus.cpu_ready(30, cycle=reset_at - 400)
        for port in starters:
            data = packets.test_frame(station(cpu), source(port, 1), 512, tag)
            stimulus.frame(port, reset_at - 220, data)
            tag += 1
        stimulus.write(reg.TB_SEC_LO, 7, cycle=reset_at - STEP_LEAD)
        stimulus.write(reg.TB_SEC_HI, 0)
        stimulus.write(reg.TB_NS, STEP_NS)
        stimulus.write(reg.TB_CTRL, 2)
        body = packets.test_frame(station(carriers[0]), source(cpu), 1504, tag)[:-4]
        stimulus.inject(reset_at - 40, 1 << carriers[0], body, must=False)
        stimulus.poll(reg.VERSION, 0xFFFFFFFF, 0, cycle=reset_at - POLL_LEAD, limit=100000)
        tag += 1

        # Frames in flight at the assertion, and one that starts inside the reset
        before, inside = carriers
        size = 1518 if SPEEDS[before] == SPEED_25G else 600
        data = packets.test_frame(station(before ^ 1), ignored_source(index, 0, before), size, tag)
        carry_before = stimulus.frame(before, reset_at - 60, data, lane=8, must=False)
        if hold >= 30:
            for port in starters:
                data = packets.test_frame(station(port ^ 1), source(port, 2), 64, tag + 1)
                stimulus.frame(port, reset_at - 4, data, lane=0, must=False)
        size = 1000 if SPEEDS[inside] == SPEED_25G else 600
        data = packets.test_frame(station(inside ^ 1), ignored_source(index, 1, inside), size,
                                  tag + 2)
        carry_inside = stimulus.frame(inside, reset_at + max(1, hold // 3), data, must=False)
        body = packets.test_frame(station(waiting), source(cpu, 1), 200, tag + 3)[:-4]
        stimulus.inject(reset_at, 1 << waiting, body)
        tag += 4
        stimulus.block_reset(reset_at, length=hold, offset_ps=offset)

        # The epoch starts in r, as the poll is cut by the reset and the go is next on the bus
        stimulus.go()
        base = release
        if access == "read":
            stimulus.read(reg.VERSION, cycle=access_at)
        else:
            stimulus.write(reg.DEVICE_ID, 0x5A, cycle=access_at)
            stimulus.read(reg.DEVICE_ID)
        stimulus.write(reg.TB_CTRL, 1)
        for address in (reg.TB_SEC_LO, reg.TB_SEC_HI, reg.TB_NS, reg.TB_FRAC):
            stimulus.read(address)
        stimulus.pps(1, cycle=pps_at)
        stimulus.pps(0, cycle=pps_at + 60)
        stimulus.cpu_ready(100, cycle=0)
        stimulus.read(reg.TB_PPS_CTRL, cycle=pps_at + 20)
        for address in (reg.TB_PPS_SEC_LO, reg.TB_PPS_NS, reg.TB_PPS_FRAC):
            stimulus.read(address, check=pps_at >= SYNC_CYCLES + 1)
        starts = []
        for role, (port, cycle) in enumerate(zip(starters, (1, 2))):
            data = packets.test_frame(station(port ^ 1), ignored_source(index, 2 + role, port),
                                      64 + 64 * role, tag)
            starts.append(stimulus.frame(port, cycle, data, lane=0, must=False))
            tag += 1
        plan.append({"start": start, "release": release, "offset": offset,
                     "access_at": access_at, "access": access, "pps_at": pps_at,
                     "starters": starters, "carry_before": carry_before,
                     "carry_inside": carry_inside, "starts": starts,
                     "ignored_sources": [ignored_source(index, role, port) for role, port in
                                         enumerate(carriers + starters)]})

        # Nothing was counted before init_done
        stimulus.wait_init()
        skip_port = waiting
        counter_count += counter_reads(stimulus, skip_port)
        setup(stimulus)

    tag = background(stimulus, rng, TRAFFIC_START, TRAFFIC_START + 1200, tag)
    stimulus.notes["rounds"] = plan
    stimulus.notes["live_counter_reads"] = counter_count
    stimulus.notes["max_cycles"] = base + 12000
    return stimulus


def time_fields(cycle, release):
    """Time of day of a cycle from the interface's formula, zero in r + 2 at the reset
    increment, as (seconds, nanoseconds, fraction)."""
    count = (cycle - release - SYNC_CYCLES) * INCREMENT
    nanoseconds = count >> 32
    return nanoseconds // tb.NS_PER_SEC, nanoseconds % tb.NS_PER_SEC, count & 0xFFFFFFFF


def reads_after(log, cycle, address):
    return [read for read in log.reads if read[0] >= cycle and read[2] == address]


def check_pins(tally, log, plan, num_ports):
    start, release = plan["start"], plan["release"]
    missing = [cycle for cycle in range(start, release + PIN_WINDOW) if cycle not in log.pins]
    tally.check("pins", not missing, f"reset at {start}: no pin record for cycles {missing[:4]}")
    for cycle in range(start, release + PIN_WINDOW):
        pins = log.pins.get(cycle)
        if pins is None:
            continue
        wanted_rst = "0" if cycle < release else "1"
        tally.check("pins", pins.rst_n == wanted_rst, f"rst_n {pins.rst_n} in cycle {cycle}, "
                    f"reset {start} to {release}")
        if cycle < release + SYNC_CYCLES:
            ready = pins.awready + pins.wready + pins.arready
            tally.check("register-ready", ready == "000", f"awready, wready, arready {ready} "
                        f"in cycle {cycle}, the logic leaves reset in {release + SYNC_CYCLES}")
        tally.check("inject-ready", pins.s_tready == "0",
                    f"s_axis_tready {pins.s_tready} in cycle {cycle} before init_done")
        tally.check("cpu-valid", pins.m_tvalid == "0",
                    f"m_axis_tvalid {pins.m_tvalid} in cycle {cycle} before init_done")
        tally.check("pps-out", pins.pps_out == "0", f"pps_out {pins.pps_out} in cycle {cycle}")
        try:
            strobes, busy = int(pins.tx_strobe, 16), int(pins.tx_busy, 16)
        except ValueError:
            tally.check("tx-idle", False, f"unknown transmit strobe or word in cycle {cycle}: "
                        f"{pins.tx_strobe} {pins.tx_busy}")
            continue
        tally.check("tx-idle", not strobes & busy & ((1 << num_ports) - 1),
                    f"ports {strobes & busy:x} send other than /I/ in cycle {cycle}")
    waiting = [cycle for cycle in range(release, release + SYNC_CYCLES + 1)
               if cycle in log.pins and log.pins[cycle].s_tvalid == "1"]
    tally.check("stimulus", len(waiting) == SYNC_CYCLES + 1,
                f"s_axis_tvalid offered in {waiting} of r to r + 2 after the release at {release}")


def check_access(tally, log, plan):
    start, release = plan["start"], plan["release"]
    ready = release + SYNC_CYCLES
    taken = [cycle for cycle, _ in log.taken if cycle >= start]
    tally.check("first-access", bool(taken) and taken[0] == ready,
                f"first access after the reset {start} to {release} taken in {taken[:1]}, "
                f"expected {ready}")
    presented = release + plan["access_at"]
    pins = log.pins.get(presented)
    field = "arvalid" if plan["access"] == "read" else "awvalid"
    tally.check("stimulus", pins is not None and getattr(pins, field) == "1",
                f"{plan['access']} not presented in cycle {presented}")
    if plan["access"] == "write":
        handshakes = [issue for issue, done, address, *_ in log.writes
                      if address == reg.DEVICE_ID and issue >= release]
        index = [i for i, write in enumerate(log.writes)
                 if write[2] == reg.DEVICE_ID and write[0] >= release]
        tally.check("first-access", bool(index) and log.write_taken[index[0]] == ready,
                    f"write presented in {handshakes[:1]} completes its handshakes in "
                    f"{[log.write_taken[i] for i in index[:1]]}, expected {ready}")


def check_time(tally, log, plan):
    release = plan["release"]
    snapshots = [log.write_taken[index] for index, write in enumerate(log.writes)
                 if write[2] == reg.TB_CTRL and write[3] == 1 and write[0] >= release]
    if not tally.check("time", bool(snapshots) and snapshots[0] is not None,
                       f"no snapshot after the release at {release}"):
        return
    seconds, nanoseconds, fraction = time_fields(snapshots[0] + tb.SNAPSHOT_DELAY, release)
    wanted = {reg.TB_SEC_LO: seconds & 0xFFFFFFFF, reg.TB_SEC_HI: seconds >> 32,
              reg.TB_NS: nanoseconds, reg.TB_FRAC: fraction}
    for address, value in wanted.items():
        reads = reads_after(log, snapshots[0], address)
        tally.check("time", bool(reads) and reads[0][3] == value,
                    f"snapshot written in {snapshots[0]} reads {address:04x} = "
                    f"{[hex(read[3]) for read in reads[:1]]}, expected {value:#x}")

    # A level that rises in r + 2 is no edge; from r + 3 on it is captured in its own cycle
    edge = release + plan["pps_at"]
    captured = plan["pps_at"] >= SYNC_CYCLES + 1
    control = reads_after(log, release, reg.TB_PPS_CTRL)
    tally.check("pps-capture", bool(control) and (control[0][3] >> 1) & 1 == captured,
                f"TB_PPS_CTRL after pps_in rose in {edge} reads "
                f"{[hex(read[3]) for read in control[:1]]}, capture expected: {captured}")
    if captured:
        seconds, nanoseconds, fraction = time_fields(edge, release)
        for address, value in ((reg.TB_PPS_SEC_LO, seconds), (reg.TB_PPS_NS, nanoseconds),
                               (reg.TB_PPS_FRAC, fraction)):
            reads = reads_after(log, release, address)
            tally.check("pps-capture", bool(reads) and reads[0][3] == value,
                        f"capture of the edge in {edge} reads {address:04x} = "
                        f"{[hex(read[3]) for read in reads[:1]]}, expected {value:#x}")


def check_ignored(tally, log, plan, bound, num_ports):
    start, release = plan["start"], plan["release"]
    ident = plan["carry_before"]
    rx = log.rx.get(ident)
    tally.check("stimulus", rx is not None and rx[1] < start
                and log.rx_end.get(ident, 0) > release + SYNC_CYCLES,
                f"frame {ident} does not cross the reset {start} to {release}: {rx}, "
                f"end {log.rx_end.get(ident)}")
    ident = plan["carry_inside"]
    rx = log.rx.get(ident)
    tally.check("stimulus", rx is not None and start <= rx[1] < release
                and log.rx_end.get(ident, 0) > release + SYNC_CYCLES,
                f"frame {ident} does not start inside the reset {start} to {release}: {rx}, "
                f"end {log.rx_end.get(ident)}")
    for offset, ident in zip((1, 2), plan["starts"]):
        rx = log.rx.get(ident)
        tally.check("stimulus", rx is not None and rx[1] == release + offset,
                    f"frame {ident} starts in {rx and rx[1]}, planned for r + {offset} = "
                    f"{release + offset}")

    # None of them leaves on any port or reaches the CPU
    sources = {packets.mac_bytes(mac) for mac in plan["ignored_sources"]}
    sent = [(frame.port, frame.cycle) for frame in log.tx if frame.cycle >= start
            and frame.data[6:12] in sources]
    tally.check("ignored", not sent, f"frames received around the release at {release} "
                f"were sent at {sent[:4]}")
    stream = b"".join(beat[1].to_bytes(16, "little") for beat in log.cpu_beats
                      if beat[0] >= start)
    tally.check("ignored", not any(mac in stream for mac in sources),
                f"a frame received around the release at {release} reached the CPU")

    # Nothing else leaves before init_done
    sent = [(frame.port, frame.cycle) for frame in log.tx if start <= frame.cycle < bound]
    tally.check("tx-idle", not sent, f"frames sent at {sent[:4]} before init_done")
    beats = [beat[0] for beat in log.cpu_beats if start <= beat[0] < bound]
    tally.check("cpu-valid", not beats, f"m_axis beats at {beats[:4]} before init_done")
    accepted = [cycle for cycle in log.injects.values() if start <= cycle < bound]
    tally.check("inject-ready", not accepted, f"injects taken at {accepted} before init_done")


def check_busy(tally, log, plan):
    """The traffic the reset was meant to meet was there."""
    start = plan["start"]
    tally.check("stimulus", any(cycle == start for cycle, _ in log.aborts),
                f"no register access in progress at the assertion in {start}")
    tally.check("stimulus", start in log.inject_abort_cycles,
                f"no inject packet in progress at the assertion in {start}")
    tally.check("stimulus", any(start - 40 <= beat[0] < start for beat in log.cpu_beats),
                f"no m_axis beat in the 40 cycles before the assertion in {start}")
    tally.check("stimulus", any(frame.broken and start - 400 <= frame.cycle < start
                                for frame in log.tx),
                f"no frame on a transmit port at the assertion in {start}")
    levels = [level for cycle, level in log.pps_out if cycle < start]
    tally.check("pps-out", bool(levels) and levels[-1] == 1 and (start, 0) in log.pps_out,
                f"pps_out was not high before {start} and low from it: "
                f"{[change for change in log.pps_out if start - 400 <= change[0] <= start]}")
    falls = [ps for cycle, ps in log.reset_falls if cycle == start]
    tally.check("assertion", falls == [plan["offset"]],
                f"rst_n fell {falls} ps into cycle {start}, planned {plan['offset']}")


def check_counters(tally, log, num_ports, plans):
    reads = [read for read in log.reads if reg.CNT_BASE <= read[2] < reg.CNT_BASE + 0x4000]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        name = reg.COUNTERS[offset // 8]
        value = low[3] | (high[3] << 32)
        tally.check("counter", high[2] == low[2] + 4 and value == 0,
                    f"port {port} {name} reads {value} right after init_done, expected 0")
    # Every counter of every Ethernet port but the tx_frames of the port that the waiting packet
    # reaches, and the CPU port's tx_frames, as a low and a high half
    wanted = len(plans) * len(COUNTED) * num_ports * 2
    tally.check("counter", len(reads) == wanted, f"{len(reads)} counter reads, expected {wanted}")


def check(tally, expected, log, matcher, scenario):
    num_ports = scenario["num_ports"]
    plans = scenario["notes"]["rounds"]
    tally.check("run", len(log.resets) == len(plans) + 1,
                f"{len(log.resets) - 1} block resets, planned {len(plans)}")
    for index, plan in enumerate(plans):
        start, release = plan["start"], plan["release"]
        tally.check("stimulus", (start, release) in log.resets,
                    f"reset {start} to {release} not in the log {log.resets}")
        tally.check("stimulus", log.epochs.get(index + 1) == release,
                    f"epoch {index + 1} starts in {log.epochs.get(index + 1)}, not in r = "
                    f"{release}")
        bound = [first_poll for begin, first_poll in expected.init_windows if begin == release]
        if not tally.check("init", bool(bound), f"no poll shows init running after {release}"):
            continue
        check_pins(tally, log, plan, num_ports)
        check_access(tally, log, plan)
        check_time(tally, log, plan)
        check_ignored(tally, log, plan, bound[0], num_ports)
        check_busy(tally, log, plan)
    check_counters(tally, log, num_ports, plans)
