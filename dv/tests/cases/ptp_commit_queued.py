"""COMMITs of an egress's PTP correction and speed while copies queue for it from three ports.

Ports 0, 2 and 3 send PTPv2 event messages over Ethernet to port 1, each at about a third of
the line rate, so copies queue for port 1 in the ingress buffers. Every 40 to 120 cycles a
COMMIT toggles PTP correction at port 1, and in the second half of the run a COMMIT moves it
between 25G and 10G with correction held. A copy whose /S/ strobe is in cycle w + 5 of a
COMMIT takes the old set and one in w + 6 or later the new one, and every copy leaves whole.
The check reports how near the COMMITs came to the /S/ strobes of queued copies.
"""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source
from model import packets
from model import registers as reg

EGRESS = 1
INGRESSES = (0, 2, 3)
VLAN_BASE = 100
SIZES = (72, 171)
# Pdelay messages padded by one to three bytes, which tshark decodes to no FCS status
SHORT_PADDING = (73, 74, 75)
# Each ingress sends at about a third of the line rate
LOAD_SPACING = 3
TOGGLE_GAP = (40, 120)
TOGGLE_CYCLES = 60_000
# Speed COMMITs come less often, so each 10G stretch drains before the next rise
SPEED_GAP = (100, 220)
SPEED_CYCLES = 120_000
START = 100
APPLIES_AFTER = 6


def config_value(speed, ptp):
    return speed | (1 << 1) | (ptp << 4)


def traffic(stimulus, rng, start, end, tag):
    for ingress in INGRESSES:
        cycle = start + rng.randrange(40)
        while cycle < end:
            length = rng.randrange(SIZES[0], SIZES[1] + 1)
            message_type = rng.randrange(4)
            if message_type >= 2 and length in SHORT_PADDING:
                length = SIZES[0]
            data = packets.ptp_event_ethernet(source(ingress), tag, message_type,
                                              rng.getrandbits(40), length=length)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            cycle += LOAD_SPACING * frame_cycles(length, SPEED_25G) + rng.randrange(-6, 7)
    return tag


def build(seed):
    stimulus, rng = new_case("ptp_commit_queued", 4, seed)
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress in INGRESSES}
    configure(stimulus, mtu=1518, per_port=per_port)
    for ingress in INGRESSES:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << EGRESS), 0)
    stimulus.notes.update(speed_rule=True, error_limit=1000)
    stimulus.go()

    # PTP correction toggled at the 25G egress
    tag = traffic(stimulus, rng, START, START + TOGGLE_CYCLES, 0)
    ptp = 0
    cycle = START + 200
    toggles = []
    while cycle < START + TOGGLE_CYCLES - 200:
        ptp ^= 1
        stimulus.write(reg.port_reg(EGRESS, reg.PORT_CFG), config_value(SPEED_25G, ptp),
                       cycle=cycle)
        stimulus.commit()
        toggles.append(ptp)
        cycle += rng.randrange(*TOGGLE_GAP)

    # Speed moved between 25G and 10G with correction held, on for the first half
    stimulus.go()
    tag = traffic(stimulus, rng, START, START + SPEED_CYCLES, tag)
    speed = SPEED_25G
    cycle = START + 300
    speeds = []
    while cycle < START + SPEED_CYCLES - 600:
        speed = 1 - speed
        held = 1 if cycle < START + SPEED_CYCLES // 2 else 0
        stimulus.write(reg.port_reg(EGRESS, reg.PORT_CFG), config_value(speed, held),
                       cycle=cycle)
        stimulus.commit()
        stimulus.change_speed_at_gap(EGRESS, speed, cycle)
        speeds.append(speed)
        cycle += rng.randrange(*SPEED_GAP)
    if speed != SPEED_25G:
        stimulus.write(reg.port_reg(EGRESS, reg.PORT_CFG), config_value(SPEED_25G, 0),
                       cycle=START + SPEED_CYCLES)
        stimulus.commit()
        stimulus.change_speed_at_gap(EGRESS, SPEED_25G, START + SPEED_CYCLES)
    stimulus.notes.update(toggles=len(toggles), speeds=len(speeds))
    stimulus.read_counters(INGRESSES, ("rx_frames", "drop_admission"),
                           cycle=START + SPEED_CYCLES + 3000)
    stimulus.notes["max_cycles"] = 2 * START + TOGGLE_CYCLES + SPEED_CYCLES + 40_000
    stimulus.drain = 3000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Places of the egress's /S/ strobes against the COMMIT write cycles before them."""
    commits = []
    setting = old = config_value(SPEED_25G, 0)
    for index, (_, _, address, data, _) in enumerate(log.writes):
        if address == reg.port_reg(EGRESS, reg.PORT_CFG):
            setting = data
        elif address == reg.COMMIT and data & 1 and log.write_taken[index] is not None:
            kind = "speed down" if old & 1 and not setting & 1 else (
                "speed up" if setting & 1 and not old & 1 else
                f"correction {'on' if setting & 0x10 else 'off'}")
            commits.append((log.write_taken[index], kind))
            old = setting
    frames = sorted((frame for frame in log.tx if frame.port == EGRESS),
                    key=lambda frame: frame.cycle)
    near = {}
    for frame in frames:
        for cycle, kind in commits:
            if 0 <= frame.cycle - cycle <= 8:
                key = (kind.split()[0], frame.cycle - cycle, frame.lane)
                near[key] = near.get(key, 0) + 1
                if frame.error and len(frame.data) < 20:
                    print(f"cut copy at {frame.cycle}, lane {frame.lane}: w + "
                          f"{frame.cycle - cycle} of a COMMIT of {kind}")
    print("egress /S/ strobes by COMMIT kind, cycles after its write cycle and lane: "
          + ", ".join(f"{kind} w+{offset} lane {lane}: {count}"
                      for (kind, offset, lane), count in sorted(near.items())))
    # Every admitted frame has one copy, to the egress, and none may be lost to a COMMIT
    reads = [read for read in log.reads if read[2] >= reg.CNT_BASE]
    counts = {}
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        counts[(port, reg.COUNTERS[offset // 8])] = low[3] | (high[3] << 32)
    admitted = sum(counts.get((port, "rx_frames"), 0) - counts.get((port, "drop_admission"), 0)
                   for port in INGRESSES)
    whole = sum(1 for frame in frames if not frame.error and not frame.broken)
    tally.check("count", len(counts) == 2 * len(INGRESSES) and whole == admitted,
                f"{whole} whole copies left port {EGRESS}, {admitted} frames were admitted")
    print(f"admitted {admitted}, left whole {whole}")
    for kind, offset in (("correction", 4), ("correction", 5), ("correction", 6),
                         ("speed", 4), ("speed", 5), ("speed", 6)):
        tally.check("exercised", near.get((kind, offset, 0), 0) > 0, f"no /S/ in lane 0 at "
                    f"w + {offset} of a COMMIT of {kind}")
