"""Long permutation runs at full line rate, with delivery reported per frame size."""

from common import configure, new_case, source, station, unicast_entries
from model import packets
from model import registers as reg
from model import timebase as tb

SPEED_NAMES = {tb.SPEED_10G: "10G", tb.SPEED_25G: "25G"}

RANDOM = "64..1518"
# Bytes on the wire beside the frame: preamble, SFD and the mean gap
WIRE_EXTRA = 8 + 12
START = 40
COUNTERS = ("rx_frames", "tx_frames", "drop_admission")


def derangement(ports, rng):
    """A permutation of ports with no fixed point."""
    targets = list(ports)
    while any(port == target for port, target in zip(ports, targets)):
        rng.shuffle(targets)
    return dict(zip(ports, targets))


def burst_sizes(bursts, rng):
    """Frame sizes of one ingress: a burst of each fixed size, then the random mix."""
    sizes = []
    for size, count in bursts:
        for _ in range(count):
            sizes.append((size, rng.randint(64, 1518) if size == RANDOM else size))
    return sizes


def build_permutation(name, ports, seed, speeds, groups, bursts):
    """Every ingress sends its bursts back to back from START to its own egress.

    Every frame is due at START, so the receive model sends each one as soon as the gap
    rule allows, which is the line rate with a 12-byte mean gap and /S/ in lane 0 or 8
    as the deficit gives. The receive strobes of the ports take different phases.
    """
    stimulus, rng = new_case(name, ports, seed, speeds)
    for port in range(ports):
        stimulus.set_speed(port, stimulus.pcs[port]["speed"], rx_phase=(port * 7) % 33)
    configure(stimulus)
    unicast_entries(stimulus, list(range(ports)))
    stimulus.go()

    targets = {}
    for group in groups:
        targets.update(derangement(group, rng))
    stimulus.notes["permutation"] = targets
    frames = {}
    tag = 0
    longest = 0
    for ingress in range(ports):
        egress = targets[ingress]
        wire = 0
        for label, size in burst_sizes(bursts, rng):
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            ident = stimulus.frame(ingress, START, data)
            frames[str(ident)] = [ingress, egress, str(label)]
            tag += 1
            wire += size + WIRE_EXTRA
        longest = max(longest, int(wire / tb.bytes_per_cycle(stimulus.pcs[ingress]["speed"])))
    stimulus.notes["sustained"] = frames
    end = START + longest + 3000
    stimulus.read_counters(range(ports), COUNTERS, cycle=end)
    stimulus.notes["max_cycles"] = end + 20_000
    return stimulus


def counter_values(log):
    values = {}
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        values[(port, reg.COUNTERS[offset // 8])] = low[3] | (high[3] << 32)
    return values


def check_permutation(tally, expected, log, matcher, scenario):
    """Every frame leaves its egress whole, in order, and nothing is dropped at admission.

    The model marks a queued copy optional once it cannot tell whether the ingress buffer
    is full, so the delivery of every frame is counted here rather than through the
    model's required copies.
    """
    frames = scenario["notes"]["sustained"]
    left = {}
    for copy, frame in matcher.matched:
        if not frame.error and str(copy.frame_id) in frames:
            left[str(copy.frame_id)] = frame
    # Sizes are reported per ingress speed where the run has both
    speeds = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}
    mixed = len({speeds[entry[0]] for entry in frames.values()}) > 1
    labels = []
    for ingress, _, size in frames.values():
        label = (size, speeds[ingress] if mixed else None)
        if label not in labels:
            labels.append(label)
    for size, speed in labels:
        idents = [ident for ident, entry in frames.items()
                  if entry[2] == size and (speed is None or speeds[entry[0]] == speed)]
        label = size if speed is None else f"{SPEED_NAMES[speed]} {size}"
        sent = sum(1 for ident in idents if int(ident) in log.rx)
        delivered = sum(1 for ident in idents if ident in left)
        worst = {}
        for ident in idents:
            ingress = frames[ident][0]
            worst.setdefault(ingress, [0, 0])
            worst[ingress][1] += 1
            worst[ingress][0] += ident in left
        low = min(worst.items(), key=lambda item: item[1][0] / item[1][1])
        print(f"{label} bytes: {delivered} of {sent} delivered ({100.0 * delivered / sent:.2f}%),"
              f" lowest ingress {low[0]} with {low[1][0]} of {low[1][1]}")
        tally.check("sustained-delivery", sent == len(idents),
                    f"{label} bytes: {len(idents) - sent} frames never sent by the testbench")
        tally.check("sustained-delivery", delivered == len(idents),
                    f"{label} bytes: {delivered} of {len(idents)} frames left whole")

    # Order per ingress on its egress, by departure against arrival
    for ingress, egress in scenario["notes"]["permutation"].items():
        ingress = int(ingress)
        order = sorted((frame.cycle, int(ident)) for ident, frame in left.items()
                       if frames[ident][0] == ingress)
        idents = [ident for _, ident in order]
        tally.check("sustained-order", idents == sorted(idents),
                    f"ingress {ingress} to {egress}: frames left out of arrival order")
        lanes = [log.rx[int(ident)][2] for ident, entry in frames.items()
                 if entry[0] == ingress and int(ident) in log.rx]
        tally.check("sustained-lanes", len(set(lanes)) == 2 or len(lanes) < 2,
                    f"ingress {ingress}: every /S/ in lane {lanes[:1]}, so the run is not at "
                    "line rate")

    rx_lanes = [log.rx[int(ident)][2] for ident in frames if int(ident) in log.rx]
    tx_lanes = [frame.lane for frame in left.values()]
    print(f"/S/ in lane 8: {rx_lanes.count(8)} of {len(rx_lanes)} frames received, "
          f"{tx_lanes.count(8)} of {len(tx_lanes)} sent")

    read = counter_values(log)
    drops = {port: value for (port, name), value in read.items()
             if name == "drop_admission" and value}
    print(f"admission drops by ingress: {drops or 'none'}")
    tally.check("sustained-counters", len(read) == len(scenario["notes"]["permutation"])
                * len(COUNTERS), f"{len(read)} counters read")
    tally.check("sustained-counters", not drops, f"frames dropped at admission: {drops}")
