"""A short soft reset of a port while other ingresses hold queued copies for it."""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

PORT = 2
FEEDERS = (0, 1, 3)
SLOW = 5
STOP_AT = 2500
STOP_CYCLES = 12
POLLS = 80
# Cycles after the copies stop being dropped by which busy must read 0: the rule allows 4,
# and one round of counter reads (about 40 cycles) lies between the samples
BUSY_FALL = 60
# Copies whose frame starts this close to the restart may go either way
EDGE = 20


def drop_reads(stimulus, ports):
    for port in ports:
        address = reg.counter_reg(port, "drop_disabled")
        stimulus.read(address, check=False)
        stimulus.read(address + 4, check=False)


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("reset_queued_copies", 8, seed, speeds)
    stimulus.notes["strict_restart"] = True
    configure(stimulus)
    for port in (PORT, SLOW):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag = 0
    senders = [(feeder, PORT, 0.5) for feeder in FEEDERS] + [(PORT, SLOW, 1.0)]
    for ingress, egress, share in senders:
        speed = stimulus.pcs[ingress]["speed"]
        cycle = 20 + rng.randrange(50)
        while cycle < STOP_AT - EDGE - frame_cycles(1518, speed):
            size = rng.choice((64, 256, 1024, 1518))
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((-1, 0, 8)))
            tag += 1
            cycle += int(frame_cycles(size, speed) / share)

    # Stop, read busy at once, and restart a few cycles later
    control = reg.port_reg(PORT, reg.PORT_CTRL)
    status = reg.port_reg(PORT, reg.PORT_STATUS)
    stimulus.write(control, 0x3, cycle=STOP_AT)
    stimulus.read(status, check=False)
    stimulus.write(control, 0x1, cycle=STOP_AT + STOP_CYCLES)
    for _ in range(POLLS):
        stimulus.read(status, check=False)
        drop_reads(stimulus, FEEDERS + (PORT,))

    # New frames for the port after the restart leave normally
    for index, feeder in enumerate(FEEDERS):
        data = packets.test_frame(station(PORT), source(feeder, 1), 512, tag)
        stimulus.frame(feeder, STOP_AT + 200 + 40 * index, data)
        tag += 1
    stimulus.read(status, check=False, cycle=STOP_AT + 12000)
    drop_reads(stimulus, FEEDERS + (PORT,))
    stimulus.drain = 2000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    writes = [(issue, done) for issue, done, address, *_ in log.writes
              if address == reg.port_reg(PORT, reg.PORT_CTRL)]
    tally.check("busy", len(writes) == 2, f"{len(writes)} writes of PORT_CTRL")
    if len(writes) != 2:
        return
    stop, restart = writes[0][1], writes[1]

    # No copy queued before the restart leaves the port after it
    for copy, frame in matcher.matched:
        if frame.port == PORT and copy.sof_cycle < restart[0] - EDGE:
            tally.check("queued", frame.cycle <= stop,
                        f"frame {copy.frame_id} from port {copy.ingress}, SOF {copy.sof_cycle}, "
                        f"left port {PORT} at {frame.cycle} after the stop at {stop}")
    late = [copy for copy in expected.copies
            if copy.egress == PORT and copy.sof_cycle > restart[1]]
    sent = {copy.frame_id for copy, frame in matcher.matched if frame.port == PORT}
    tally.check("queued", len(late) == len(FEEDERS) and all(copy.frame_id in sent
                                                            for copy in late),
                f"frames sent to port {PORT} after the restart: {len(late)} expected, "
                f"{sum(1 for copy in late if copy.frame_id in sent)} left")

    # Busy against the drop counters, read in turn
    status = reg.port_reg(PORT, reg.PORT_STATUS)
    samples = []
    total = None
    for issue, done, address, data, _ in log.reads:
        if address == status:
            if total is not None:
                samples.append(total)
            total = [issue, data & 1, 0]
        elif reg.CNT_BASE <= address and total is not None and (address - reg.CNT_BASE) % 8 == 0:
            total[2] += data
    if total is not None:
        samples.append(total)
    tally.check("busy", len(samples) >= POLLS, f"{len(samples)} busy samples")
    if len(samples) < POLLS:
        return
    first, final = samples[0], samples[-1]
    tally.check("busy", first[1] == 1, f"busy read {first[1]} right after the stop")
    settled = next(sample[0] for sample in samples if sample[2] == final[2])
    dropped = final[2] - samples[1][2]
    print(f"copies dropped: {final[2]}, after the restart: {dropped}, drops end by {settled}, "
          f"busy samples {''.join(str(sample[1]) for sample in samples)}")
    tally.check("busy", final[2] > 0, "no queued copy was dropped at all")
    for issue, busy, count in samples[1:]:
        if count < final[2]:
            tally.check("busy", busy == 1, f"busy read 0 at {issue} with {final[2] - count} "
                        "drops still to come")
        elif issue > settled + BUSY_FALL:
            tally.check("busy", busy == 0, f"busy read 1 at {issue}, the drops ended by "
                        f"{settled}")
