"""Back-to-back 64-byte PTP Syncs over Ethernet at 25G with correction on, against the line rate.

The ingress sends each burst at full line rate with a 12-byte average gap, so
after the first few frames the next copy is always waiting at the egress. The
deficit idle count then holds the egress gaps to the same average, and every
frame must leave. The interface lets a PTP event message over Ethernet start in
lane 8 only at such a port, which gives gaps of 8 and 24 bytes in turn, a mean
of 16, and about 95.5% of the line rate. This case holds the egress to the
requirement's deficit idle count, so it fails until those messages can start
in lane 0. Bursts of plain 64-byte frames at 25G and 10G beside them are the
control, and the 25G one must keep the line rate as well.
"""

from common import SPEED_10G, configure, new_case, source, station
from model import packets
from model import registers as reg

BURST = 3000
# Ingress, egress, VID and the kind of frame sent back to back
PATHS = ((0, 1, 10, "sync"), (2, 3, 20, "sync-tagged"), (4, 5, 30, "plain"),
         (6, 7, 40, "plain-10g"))
COUNTERS = ("rx_frames", "tx_frames", "drop_admission", "tx_cut", "tx_stored")
START = 40
# Gaps before the egress has a standing backlog are left out
SETTLE = 50
MEAN_GAP = 12
DEFICIT_MAX = 7


def build(seed):
    stimulus, rng = new_case("ptp_sync_rate", 8, seed, {6: SPEED_10G, 7: SPEED_10G})
    per_port = {}
    for ingress, egress, vid, _ in PATHS:
        per_port[ingress] = {"vid": vid}
        per_port[egress] = {"ptp": 1}
    configure(stimulus, per_port=per_port)
    for ingress, egress, vid, _ in PATHS:
        stimulus.vlan_write(vid, (1 << ingress) | (1 << egress), 0)
        stimulus.uc_insert(vid, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    bursts = {}
    for ingress, egress, vid, kind in PATHS:
        frames = []
        for index in range(BURST):
            correction = rng.getrandbits(40)
            if kind == "sync":
                data = packets.ptp_sync_ethernet(source(ingress), index, correction)
            elif kind == "sync-tagged":
                data = packets.ptp_sync_ethernet(source(ingress), index, correction, vid=vid)
            else:
                data = packets.test_frame(station(egress), source(ingress), 64, index)
            # Every frame is due at the start, so the receive model sends them back to back
            frames.append(stimulus.frame(ingress, START, data))
        bursts[egress] = {"kind": kind, "frames": frames}
    stimulus.notes["bursts"] = bursts
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=80_000)
    stimulus.notes["max_cycles"] = 200_000
    stimulus.drain = 4000
    return stimulus


def counters(log):
    """Counter values read after the bursts, by port and name, for the report."""
    values = {}
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        values[(port, reg.COUNTERS[offset // 8])] = low[3] | (high[3] << 32)
    return values


def check(tally, expected, log, matcher, scenario):
    """All frames of each burst leave, and their gaps average at most 12 bytes."""
    read = counters(log)
    for ingress, egress, _, kind in PATHS:
        print(f"{kind}: ingress {ingress} drop_admission {read.get((ingress, 'drop_admission'))}, "
              f"egress {egress} tx_cut {read.get((egress, 'tx_cut'))} tx_stored "
              f"{read.get((egress, 'tx_stored'))}")
    for egress, burst in scenario["notes"]["bursts"].items():
        egress = int(egress)
        kind = burst["kind"]
        idents = set(burst["frames"])
        sent = [frame for copy, frame in matcher.matched
                if copy.egress == egress and copy.frame_id in idents and not frame.error]
        tally.check("burst-delivery", len(sent) == len(idents), f"{kind} burst to port {egress}: "
                    f"{len(sent)} of {len(idents)} frames left whole")
        sent.sort(key=lambda frame: frame.cycle)
        gaps = [frame.gap for frame in sent[SETTLE + 1:]]
        if not gaps:
            tally.check("burst-rate", False, f"{kind} burst to port {egress}: no gap to measure")
            continue
        # The first rule's lower bound and the second rule's upper bound over the run of gaps
        total = sum(gaps)
        count = len(gaps)
        span = sent[-1].cycle - sent[SETTLE].cycle
        ingress = sorted(log.rx[ident][1] for ident in idents if ident in log.rx)
        ingress_span = ingress[-1] - ingress[SETTLE] if len(ingress) > SETTLE else 0
        lane8 = sum(1 for frame in sent if frame.lane == 8)
        print(f"{kind} burst to port {egress}: {len(sent)} frames, {lane8} from lane 8, after "
              f"the first {SETTLE} mean gap {total / count:.2f} "
              f"bytes, {min(gaps)} to {max(gaps)}, egress over {span} cycles against "
              f"{ingress_span} at the ingress")
        tally.check("burst-rate", total <= MEAN_GAP * count + DEFICIT_MAX,
                    f"{kind} burst to port {egress}: {count} gaps add up to {total} bytes, more "
                    f"than {MEAN_GAP * count + DEFICIT_MAX}, mean {total / count:.2f}")
        tally.check("burst-rate", total >= MEAN_GAP * count - DEFICIT_MAX,
                    f"{kind} burst to port {egress}: {count} gaps add up to {total} bytes, fewer "
                    f"than {MEAN_GAP * count - DEFICIT_MAX}")
