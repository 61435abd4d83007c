"""Stops and soft resets of a 10G egress at many phases of its traffic.

Three 25G ingresses share the egress, so its read streams hand it over from
source to source and its FIFO runs full, and between those phases one ingress
alone sends back-to-back 64-byte frames, which the egress drains by chained
reads. Each stop cuts the frame on the wire, drops what is in the egress and
what is granted behind it, and the copies still queued. Every copy that does
not leave must be counted once, in CNT_DROP_STOPPED of the egress or
CNT_DROP_DISABLED of its ingress, and nothing queued before a restart may leave
after the stop.
"""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

EGRESS = 5
SHARED = (0, 1, 2)
CHAIN = 3
LATE = 4
PHASES = 10
PHASE_CYCLES = 1600
START = 100
SIZES = (64, 64, 128, 256, 512, 1024, 1518)
# Offered load of the shared phases against the 10G egress
SHARED_LOAD = 1.1
CHAIN_CYCLES = 400
# Copies whose frame starts this close before a restart may go either way
EDGE = 24
EGRESS_COUNTERS = ("tx_frames", "tx_bytes", "tx_stomped", "drop_stopped")
INGRESS_COUNTERS = ("drop_disabled", "drop_admission")


def build(seed):
    speeds = {port: SPEED_10G for port in range(5, 8)}
    stimulus, rng = new_case("stop_egress_phases", 8, seed, speeds)
    stimulus.notes["strict_restart"] = True
    configure(stimulus)
    stimulus.uc_insert(1, packets.mac_bytes(station(EGRESS)), EGRESS)
    stimulus.go()

    control = reg.port_reg(EGRESS, reg.PORT_CTRL)
    tag = 0
    for phase in range(PHASES):
        base = START + phase * PHASE_CYCLES
        if phase % 2 == 0:
            # Several sources at once, so the egress is handed over and its FIFO fills
            for ingress in SHARED:
                speed = stimulus.pcs[ingress]["speed"]
                cycle = base + rng.randrange(40)
                while cycle < base + PHASE_CYCLES - 300:
                    size = rng.choice(SIZES)
                    data = packets.test_frame(station(EGRESS), source(ingress), size, tag)
                    stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
                    tag += 1
                    wire = frame_cycles(size, SPEED_10G) * len(SHARED) / SHARED_LOAD
                    cycle += max(frame_cycles(size, speed), int(wire * rng.uniform(0.5, 1.5)))
        else:
            # One source alone, so its queue is drained by chained reads
            speed = stimulus.pcs[CHAIN]["speed"]
            cycle = base + rng.randrange(20)
            while cycle < base + CHAIN_CYCLES:
                data = packets.test_frame(station(EGRESS), source(CHAIN), 64, tag)
                stimulus.frame(CHAIN, cycle, data, lane=rng.choice((0, 8)))
                tag += 1
                cycle += frame_cycles(64, speed)

        # The stop falls at a different point of the phase each time
        stop_at = base + 150 + rng.randrange(PHASE_CYCLES - 700)
        length = rng.randrange(6, 60)
        stimulus.write(control, 0x3 if phase % 3 else 0x0, cycle=stop_at)
        stimulus.write(control, 0x1, cycle=stop_at + length)

        # A frame from an idle ingress right after the restart must leave
        data = packets.test_frame(station(EGRESS), source(LATE), 64, tag)
        stimulus.frame(LATE, stop_at + length + 14, data)
        tag += 1

    end = START + PHASES * PHASE_CYCLES + 8000
    stimulus.read_counters([EGRESS], EGRESS_COUNTERS, cycle=end)
    stimulus.read_counters(SHARED + (CHAIN, LATE), INGRESS_COUNTERS)
    stimulus.notes["max_cycles"] = end + 20_000
    stimulus.drain = 2000
    return stimulus


def counter_values(log):
    values = {}
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        values[(port, reg.COUNTERS[offset // 8])] = low[3] | (high[3] << 32)
    return values


def check(tally, expected, log, matcher, scenario):
    control = reg.port_reg(EGRESS, reg.PORT_CTRL)
    writes = [(issue, done, data) for issue, done, address, data, *_ in log.writes
              if address == control]
    tally.check("stop", len(writes) == 2 * PHASES, f"{len(writes)} writes of PORT_CTRL")
    if len(writes) != 2 * PHASES:
        return
    # The write's response comes in w + 2, the cycle in which the port stops or restarts
    windows = [(writes[index][1], writes[index + 1][1]) for index in range(0, len(writes), 2)]

    frames = [frame for frame in log.tx if frame.port == EGRESS]
    whole = [frame for frame in frames if not frame.error and not frame.broken]
    cut = [frame for frame in frames if frame.error or frame.broken]

    # A copy queued before a restart leaves only if it left whole by the stop
    for copy, frame in matcher.matched:
        if frame.port != EGRESS or frame.error or frame.broken:
            continue
        for stop, restart in windows:
            if copy.sof_cycle < restart - EDGE and frame.cycle > stop:
                tally.check("queued", False,
                            f"frame {copy.frame_id} from port {copy.ingress}, SOF "
                            f"{copy.sof_cycle}, left at {frame.cycle} after the stop at {stop} "
                            f"(restart {restart})")

    # Every cut frame was on the wire at a stop
    for frame in cut:
        tally.check("cut", any(frame.cycle <= stop <= frame.cycle + len(frame.data) // 4 + 8
                               for stop, _ in windows),
                    f"frame cut at port {EGRESS}, /S/ at {frame.cycle}, at no stop")
    tally.check("cut", len(cut) > 0, "no stop cut a frame on the wire")

    values = counter_values(log)
    wanted = [(EGRESS, name) for name in EGRESS_COUNTERS]
    wanted += [(port, name) for port in SHARED + (CHAIN, LATE) for name in INGRESS_COUNTERS]
    missing = [key for key in wanted if key not in values]
    tally.check("count", not missing, f"counters not read: {missing}")
    if missing:
        return
    copies = [copy for copy in expected.copies if copy.egress == EGRESS]
    admission = sum(values[(port, "drop_admission")] for port in SHARED + (CHAIN, LATE))
    disabled = sum(values[(port, "drop_disabled")] for port in SHARED + (CHAIN, LATE))
    stopped = values[(EGRESS, "drop_stopped")]
    lost = len(copies) - admission - len(whole) - len(cut)
    print(f"copies {len(copies)}, admission drops {admission}, left whole {len(whole)}, cut "
          f"{len(cut)}, dropped at the queues {disabled}, discarded at the egress {stopped}")
    tally.check("count", values[(EGRESS, "tx_frames")] == len(frames),
                f"tx_frames {values[(EGRESS, 'tx_frames')]}, {len(frames)} frames at the pins")
    tally.check("count", values[(EGRESS, "tx_stomped")] == len(cut),
                f"tx_stomped {values[(EGRESS, 'tx_stomped')]}, {len(cut)} frames cut")
    sent_bytes = sum(len(frame.data) for frame in whole)
    tally.check("count", values[(EGRESS, "tx_bytes")] == sent_bytes,
                f"tx_bytes {values[(EGRESS, 'tx_bytes')]}, {sent_bytes} in whole frames")
    tally.check("count", disabled + stopped == lost,
                f"{disabled} dropped at the queues and {stopped} discarded at the egress, "
                f"{lost} copies did not leave")
    tally.check("count", stopped > 0, "no copy was discarded at the egress")
