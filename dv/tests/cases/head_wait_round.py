"""A queue head against its own ingress's fast-path, short and long copies at a busy egress."""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source, station
from model import packets

import head_wait
import sustained

INGRESS = 0
TARGET = 1
IDLE = 5
SLOW = 6
BUSY = 7
# Other ingresses on the target, with the share of their line rate they offer
FEEDERS = ((2, 0.18), (3, 0.18), (4, 0.18), (6, 0.3), (7, 0.12))
# Share of the target's line rate injected by the CPU
CPU_SHARE = 0.05
# Ingress 5 keeps the busy egress loaded
BUSY_FEEDER = 5
BUSY_SHARE = 0.5
LENGTH = 60_000
# Random delay before every ingress-0 frame, in cycles beyond its line time. The short
# copies to the busy egress are whole when granted, so their streams are released at once,
# and the jitter spreads such releases and other grants of the ingress over many offsets
# from the cycle in which a head's reservation becomes ready, which the pins do not show.
JITTER = 12
# Ingress 0's pattern: destination and size
PATTERN = ((TARGET, 256), (BUSY, 64), (IDLE, 64), (BUSY, 64), (TARGET, 64), (BUSY, 64),
           (SLOW, 1024), (BUSY, 64), (IDLE, 64))
# The specification's bound in cycles. X is its figure for 1,518-byte frames, sent at the
# slowest guaranteed rate behind the last words of a held grant's copy ahead and the words a
# stream may read for further copies of its queue, longer than any stream here.
ROUND_WAIT = 128
GRANT_RELEASE = 1549


def spec_bound(num_ports):
    """2P (A + X + N (X + N (2N + 8))), N counting the CPU port."""
    ports = num_ports + 1
    return 2 * num_ports * (ROUND_WAIT + GRANT_RELEASE
                            + ports * (GRANT_RELEASE + ports * (2 * ports + 8)))


def build(seed):
    speeds = {SLOW: SPEED_10G}
    stimulus, rng = new_case("head_wait_round", 8, seed, speeds)
    configure(stimulus)
    for port in (TARGET, IDLE, SLOW, BUSY):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    heads = []
    tag = 0
    cycle = 40
    speed = stimulus.pcs[INGRESS]["speed"]
    while cycle < LENGTH:
        for egress, size in PATTERN:
            data = packets.test_frame(station(egress), source(INGRESS), size, tag)
            ident = stimulus.frame(INGRESS, cycle, data, must=False)
            if egress == TARGET:
                heads.append(ident)
            tag += 1
            cycle += frame_cycles(size, speed) + rng.randrange(JITTER)

    for feeder, share in FEEDERS + ((BUSY_FEEDER, BUSY_SHARE),):
        egress = BUSY if feeder == BUSY_FEEDER else TARGET
        speed = stimulus.pcs[feeder]["speed"]
        cycle = 40 + rng.randrange(200)
        while cycle < LENGTH:
            data = packets.test_frame(station(egress), source(feeder), 1518, tag)
            stimulus.frame(feeder, cycle, data, must=False)
            tag += 1
            cycle += int(frame_cycles(1518, speed) / share)
    cycle = 40 + rng.randrange(200)
    while cycle < LENGTH:
        body = packets.test_frame(station(TARGET), source(stimulus.num_ports), 1518, tag)
        stimulus.inject(cycle, 1 << TARGET, body, must=False)
        tag += 1
        cycle += int(frame_cycles(1518, SPEED_25G) / CPU_SHARE)
    stimulus.notes["heads"] = heads
    stimulus.read_counters([INGRESS], ("rx_frames", "drop_admission"), cycle=LENGTH + 20_000)
    stimulus.notes["max_cycles"] = LENGTH + 60_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each head's wait at the pins against the specification's bound in cycles.

    The wait runs from the cycle at which the head may leave (its launch cycle, or the
    departure of the copy ahead of it in its queue) to its /S/, so it holds the prefill and
    the grant's own latency besides the wait for the grant, and is never shorter than it.
    """
    bound = spec_bound(scenario["num_ports"])
    heads = set(scenario["notes"]["heads"])
    measured = [(wait, others, copy) for wait, others, copy in head_wait.waits(matcher)
                if copy.frame_id in heads]
    sent = [ident for ident in heads if ident in log.rx]
    for wait, others, copy in measured:
        tally.check("head-wait", wait <= bound, f"frame {copy.frame_id} {copy.ingress}->"
                    f"{copy.egress} waited {wait} cycles as head, bound {bound}")
    # Every head leaves unless its frame failed admission, which the counter bounds
    left = {copy.frame_id for _, _, copy in measured}
    read = sustained.counter_values(log)
    drops = read.get((INGRESS, "drop_admission"))
    tally.check("head-wait", drops is not None, "drop_admission of the ingress not read")
    tally.check("head-wait", len(sent) - len(left) <= (drops or 0),
                f"{len(sent) - len(left)} of {len(sent)} heads {INGRESS}->{TARGET} never left, "
                f"with {drops} frames of the ingress dropped at admission")
    own = [frame["id"] for frame in scenario["frames"]
           if frame["port"] == INGRESS and frame["id"] in log.rx]
    gone = {copy.frame_id for copy, frame in matcher.matched
            if copy.ingress == INGRESS and not frame.error}
    tally.check("head-wait", len(own) - len(gone) <= (drops or 0),
                f"{len(own) - len(gone)} of {len(own)} frames of ingress {INGRESS} never left, "
                f"with {drops} dropped at admission")
    waits = sorted(wait for wait, _, _ in measured)
    worst = max(measured, key=lambda item: item[0], default=(0, 0, None))
    busiest = max((others for _, others, _ in measured), default=0)
    print(f"heads {INGRESS}->{TARGET}: {len(measured)} of {len(sent)} sent left, waits "
          f"{waits[0] if waits else 0}..{waits[-1] if waits else 0} cycles, median "
          f"{waits[len(waits) // 2] if waits else 0}, bound {bound}; worst head frame "
          f"{worst[2].frame_id if worst[2] else '-'} with {worst[1]} frames of other ingresses "
          f"sent on the egress meanwhile, at most {busiest} for any head; {drops} frames of "
          f"the ingress dropped at admission")
