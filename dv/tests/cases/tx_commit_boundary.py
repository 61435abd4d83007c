"""A COMMIT of transmit settings swept cycle by cycle across the departure of a copy."""

import struct

from common import SPEED_10G, configure, frame_cycles, new_case, source
from model import ethernet as eth
from model import packets
from model import registers as reg
from tx_commit_sweep import commit_writes

# Ingress, egress and the commit offsets from the frame's due cycle that straddle its departure
PATHS = (
    (0, 1, range(-6, 30)),     # 25G to 25G on the fast path, /S/ leaves about 16 cycles in
    (4, 2, range(20, 110)),    # 10G to 25G, stored whole first
)
SIZE = 128
# Trailer mode and PTP correction before and after each commit
SETTINGS = ((0, 0), (1, 1), (2, 1), (0, 1), (2, 0), (1, 0))
TRIAL = 400
SETUP_COMMITS = 2
REPEATS = 3
SEQUENCE_ID = 30


def config_value(speed, trailer, ptp):
    return speed | (1 << 1) | (trailer << 2) | (ptp << 4)


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("tx_commit_boundary", 8, seed, speeds)
    configure(stimulus)
    for ingress, egress, _ in PATHS:
        stimulus.vlan_write(10 + ingress, (1 << ingress) | (1 << egress), 0)
        stimulus.write(reg.port_reg(ingress, reg.PORT_VID), 10 + ingress)
    stimulus.commit()
    stimulus.go()
    stimulus.notes["max_cycles"] = 400_000

    tag = 0
    cycle = 40
    # Each offset three times at random strobe phases, so that the response cycle of some
    # COMMIT falls on every cycle around each path's boundary
    trials = [(path, offset) for path in PATHS for offset in path[2] for _ in range(REPEATS)]
    rng.shuffle(trials)
    step = 0
    for (ingress, egress, _), offset in trials:
        speed = stimulus.pcs[egress]["speed"]
        data = packets.ptp_sync_udp(source(ingress), tag, rng.getrandbits(40), length=SIZE)
        stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        trailer, ptp = SETTINGS[step % len(SETTINGS)]
        step += 1
        stimulus.write(reg.port_reg(egress, reg.PORT_CFG), config_value(speed, trailer, ptp),
                       cycle=cycle + offset - 8)
        stimulus.commit()
        cycle += max(TRIAL, frame_cycles(SIZE, SPEED_10G) + offset + 100) + rng.randrange(33)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The sweep reached the boundary on both paths: some copy's COMMIT had its first response
    cycle exactly 4 cycles before the strobe that took the copy's /S/, the last cycle that
    applies to it, and some exactly 3 cycles before, the first that does not. Each COMMIT must
    also be answered two cycles after its write cycle, since the model counts from the answer."""
    commits = [done for _, done, address, data, _ in log.writes
               if address == reg.COMMIT and data & 1]
    commit_writes(tally, log)
    # Two commits of the set-up, then one per trial in the order of the frames
    trial_commit = dict(enumerate(commits[SETUP_COMMITS:]))
    # Each copy is known by its PTP sequenceId, the frame's number, whether or not it matched
    offsets = {}
    for frame in log.tx:
        parsed = eth.Parsed(frame.data)
        if frame.broken or parsed.ptp_offset is None:
            continue
        ident = struct.unpack_from(">H", frame.data, parsed.ptp_offset + SEQUENCE_ID)[0]
        done = trial_commit.get(ident)
        if done is not None:
            offsets.setdefault(frame.port, set()).add(done - frame.cycle)
    for _, egress, _ in PATHS:
        seen = offsets.get(egress, set())
        near = sorted(offset for offset in seen if -12 <= offset <= 4)
        print(f"port {egress}: COMMIT response cycle against /S/ strobe, near the boundary {near}")
        tally.check("commit-boundary", {-4, -3} <= seen,
                    f"port {egress}: no copy had its COMMIT 4 and 3 cycles before its /S/ strobe")
