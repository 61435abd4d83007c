"""Trailer, PTP correction and both compensations through their range, committed mid-frame."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg
from model import timebase as tb

COMP_MAX = 0xFFFFFFFF
# Trailer mode, PTP correction, transmit and receive compensation
STEPS = (
    (0, 0, 0, 0),
    (1, 1, COMP_MAX, 0),
    (2, 0, 0, COMP_MAX),
    (2, 1, COMP_MAX, COMP_MAX),
    (0, 1, 0x00010000, 0x00008000),
    (1, 0, 0, 0),
)
# Ingress, egress: 25G cut-through, 10G cut-through with PTP, 10G into 25G (stored)
PATHS = ((0, 1), (4, 5), (6, 2))
# Event messages go to a 10G egress only; the 25G correction is ptp_timestamp's known issue
PTP_PATH = (4, 5)
PTP_GROUP = 0xE0000181
BRIDGE = 4000
# Start of each path's long frame before the commit, so that all three are on the wire
BRIDGE_LEAD = {0: 200, 4: 500, 6: 1500}


def step_frames(stimulus, rng, cycle, tag):
    end = cycle
    for ingress, egress in PATHS:
        speed = stimulus.pcs[ingress]["speed"]
        at = cycle
        for size in (64, 200, 1518):
            vid = rng.choice((None, 1))
            data = packets.test_frame(station(egress), source(ingress), size, tag, vid=vid)
            stimulus.frame(ingress, at, data, lane=rng.choice((0, 8)))
            tag += 1
            at += frame_cycles(size, speed) + 20
            if (ingress, egress) == PTP_PATH:
                data = packets.ptp_sync_udp(source(ingress), tag, correction=rng.getrandbits(40),
                                            length=rng.choice((None, 128)))
                stimulus.frame(ingress, at, data, lane=rng.choice((0, 8)))
                tag += 1
                at += frame_cycles(len(data) + 4, speed) + 20
        end = max(end, at)
    return end, tag


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("egress_settings", 8, seed, speeds)
    configure(stimulus, mtu=9216)
    for _, egress in PATHS:
        stimulus.uc_insert(1, packets.mac_bytes(station(egress)), egress)
    stimulus.mc_insert(1, PTP_GROUP, 1 << PTP_PATH[1])
    stimulus.write(reg.DEVICE_ID, 0x5C)
    stimulus.go()

    tag = 0
    cycle = 20
    for index, (trailer, ptp, tx_comp, rx_comp) in enumerate(STEPS):
        # Settings of this step take effect from the bridge frames' successors on
        if index:
            commit_at = cycle + max(BRIDGE_LEAD.values())
            for ingress, egress in PATHS:
                data = packets.test_frame(station(egress), source(ingress), BRIDGE, tag)
                stimulus.frame(ingress, commit_at - BRIDGE_LEAD[ingress], data, lane=0)
                tag += 1
            for ingress, egress in PATHS:
                speed = stimulus.pcs[egress]["speed"]
                stimulus.write(reg.port_reg(ingress, reg.PORT_RX_COMP), rx_comp,
                               cycle=commit_at - 40)
                stimulus.write(reg.port_reg(egress, reg.PORT_TX_COMP), tx_comp)
                stimulus.write(reg.port_reg(egress, reg.PORT_CFG),
                               speed | (1 << 1) | (trailer << 2) | (ptp << 4))
            stimulus.commit()
            cycle = commit_at + frame_cycles(BRIDGE, SPEED_10G) + 100
        cycle, tag = step_frames(stimulus, rng, cycle, tag)
        cycle += 100
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle + 3000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every commit must land while frames are on the wire and clear of any departure.

    A copy read from the buffer may start well before its /S/ leaves, so departures up to 300
    cycles after a commit are kept out as well.
    """
    commits = [done for _, done, address, data, _ in log.writes
               if address == reg.COMMIT and data & 1][1:]
    departures = [frame.cycle for frame in log.tx]
    speeds = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}
    for commit in commits:
        near = [cycle for cycle in departures if commit - 40 <= cycle <= commit + 300]
        tally.check("commit-placement", not near,
                    f"commit at {commit} is too close to departures {near}")
        busy = [frame for frame in log.tx if frame.cycle < commit < frame.cycle
                + len(frame.data) / tb.bytes_per_cycle(speeds[frame.port])]
        tally.check("commit-placement", len(busy) >= 2,
                    f"commit at {commit} found {len(busy)} frames on the wire")
