"""A soft reset of an egress while one ingress chains a deep queue of short copies to it."""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

INGRESS = 3
EGRESS = 7
SIZE = 64
BURST_CYCLES = 600
STOP_CYCLES = 20
# Copies whose frame starts this close to the restart may go either way
EDGE = 20
LATE_FRAMES = 3


def drop_read(stimulus, cycle=0):
    stimulus.read_counters([INGRESS], ("drop_disabled", "drop_admission"), cycle=cycle)
    stimulus.read_counters([EGRESS], ("drop_stopped", "tx_stomped"))


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("chain_port_stop", 8, seed, speeds)
    stimulus.notes["strict_restart"] = True
    configure(stimulus)
    stimulus.uc_insert(1, packets.mac_bytes(station(EGRESS)), EGRESS)
    stimulus.go()

    # Back-to-back short frames at 25G build a queue that a 10G egress drains
    # by chained reads
    tag = 0
    speed = stimulus.pcs[INGRESS]["speed"]
    cycle = 20 + rng.randrange(10)
    while cycle < 20 + BURST_CYCLES:
        data = packets.test_frame(station(EGRESS), source(INGRESS), SIZE, tag)
        stimulus.frame(INGRESS, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(SIZE, speed)

    # Stop the egress with the queue still deep, and restart it
    stop_at = cycle + 40
    control = reg.port_reg(EGRESS, reg.PORT_CTRL)
    stimulus.write(control, 0x3, cycle=stop_at)
    stimulus.write(control, 0x1, cycle=stop_at + STOP_CYCLES)

    # Frames after the restart leave normally
    for index in range(LATE_FRAMES):
        data = packets.test_frame(station(EGRESS), source(INGRESS, 1), SIZE, tag)
        stimulus.frame(INGRESS, stop_at + 400 + 60 * index, data)
        tag += 1
    drop_read(stimulus, cycle=stop_at + 6000)
    stimulus.drain = 2000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    writes = [(issue, done) for issue, done, address, *_ in log.writes
              if address == reg.port_reg(EGRESS, reg.PORT_CTRL)]
    tally.check("stop", len(writes) == 2, f"{len(writes)} writes of PORT_CTRL")
    if len(writes) != 2:
        return
    stop, restart = writes[0][1], writes[1]

    # No copy queued before the restart leaves after the stop
    early = [copy for copy in expected.copies
             if copy.egress == EGRESS and copy.sof_cycle < restart[0] - EDGE]
    left = 0
    for copy, frame in matcher.matched:
        if frame.port == EGRESS and copy.sof_cycle < restart[0] - EDGE:
            left += 1
            tally.check("queued", frame.cycle <= stop,
                        f"frame {copy.frame_id}, SOF {copy.sof_cycle}, left port {EGRESS} at "
                        f"{frame.cycle} after the stop at {stop}")
    late = [copy for copy in expected.copies
            if copy.egress == EGRESS and copy.sof_cycle > restart[1]]
    sent = {copy.frame_id for copy, frame in matcher.matched if frame.port == EGRESS}
    tally.check("queued", len(late) == LATE_FRAMES and all(copy.frame_id in sent
                                                           for copy in late),
                f"frames sent after the restart: {len(late)} expected, "
                f"{sum(1 for copy in late if copy.frame_id in sent)} left")

    # Copies still queued at the stop count at the ingress, and those already
    # granted, chained or in the egress count at the egress. Which is which
    # does not show at the pins, so the sum is checked, over every copy.
    values = {}
    for name, port in (("drop_disabled", INGRESS), ("drop_admission", INGRESS),
                       ("drop_stopped", EGRESS), ("tx_stomped", EGRESS)):
        address = reg.counter_reg(port, name)
        reads = [data for _, _, read_address, data, _ in log.reads if read_address == address]
        tally.check("count", len(reads) == 1, f"{len(reads)} reads of {name}")
        if len(reads) != 1:
            return
        values[name] = reads[0]
    frames = [frame for frame in log.tx if frame.port == EGRESS]
    cut = sum(1 for frame in frames if frame.error or frame.broken)
    whole = len(frames) - cut
    copies = sum(1 for copy in expected.copies if copy.egress == EGRESS)
    copies -= values["drop_admission"]
    dropped = values["drop_disabled"] + values["drop_stopped"]
    print(f"copies {copies}, queued before the restart {len(early)}, left before the stop "
          f"{left}, cut {cut}, dropped at the queue {values['drop_disabled']}, discarded at "
          f"the egress {values['drop_stopped']}")
    tally.check("count", dropped == copies - whole - cut,
                f"{dropped} copies counted as dropped, {copies - whole - cut} did not leave")
    tally.check("count", values["tx_stomped"] == cut,
                f"tx_stomped {values['tx_stomped']}, {cut} frames cut by the stop")
