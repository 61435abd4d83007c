"""A COMMIT of the trailer mode at every cycle around the /S/ strobe of fast-path runts.

A runt is bad, so its fast-path copy leaves whole and stomped, and with fewer than 32 bytes it
is whole in the egress long before its /S/ leaves. It must still take the committed transmit
set of the cycle four before the strobe that takes its /S/, like any other copy, so a COMMIT
with write cycle w gives it the new trailer mode exactly when that strobe is in cycle w + 6 or
later. Each trial sends one runt and one COMMIT that moves its egress to the next trailer mode,
with the COMMIT's write cycle stepped across the runt's /S/ strobe.
"""

from common import SPEED_10G, SPEED_25G, configure, new_case, source, station
from model import ethernet as eth
from model import packets
from model import registers as reg
from model import timebase as tb
from model.stimulus import RESET_CYCLES

# Lengths from the destination address to the FCS. The last two are longer runts for contrast.
SIZES = (18, 22, 27, 31, 40, 60)
LANES = (0, 8)
# Ingress and egress of each speed, each pair alone in a VLAN
PAIRS = {SPEED_25G: ((0, 1), (2, 3)), SPEED_10G: ((4, 5), (6, 7))}
VLAN_BASE = 700
# Cycles from the COMMIT's write cycle to the runt's /S/ strobe, swept past the rule's 6 both ways
OFFSETS = range(-2, 15)
APPLIES_AFTER = 6
# Cycles from the issue of a write on the idle bus to its write cycle, and from the shadow write
# to the COMMIT behind it
WRITE_LEAD = 0
SHADOW_BEFORE = 10
TRAFFIC_START = 9000
SPACING = 60
TRAILER_GROWTH = {0: 0, 1: 16, 2: 12}


def config_value(speed, trailer):
    return speed | (1 << 1) | (trailer << 2)


def runt(ingress, egress, size, tag):
    # The shortest runts end before the tag, so the source address names the trial instead
    body = packets.test_frame(station(egress), source(ingress, tag % 256), 64, tag)[:size - 4]
    return eth.with_fcs(body)


def build(seed):
    speeds = {port: SPEED_10G for ingress_egress in PAIRS[SPEED_10G] for port in ingress_egress}
    stimulus, rng = new_case("tx_settings_runt_sweep", 8, seed, speeds)
    pairs = [pair for speed in (SPEED_25G, SPEED_10G) for pair in PAIRS[speed]]
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress, _ in pairs}
    configure(stimulus, per_port=per_port)
    for ingress, egress in pairs:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)

    trials = [(speed, lane, size, offset) for speed in (SPEED_25G, SPEED_10G)
              for lane in LANES for size in SIZES for offset in OFFSETS]
    rng.shuffle(trials)
    mode = {egress: 0 for _, egress in pairs}
    sequence = []
    cycle = TRAFFIC_START
    for tag, (speed, lane, size, offset) in enumerate(trials):
        ingress, egress = rng.choice(PAIRS[speed])
        # Absolute cycles: the frame's /S/ at the first receive strobe from cycle on, and its
        # copy's /S/ strobe by the launch rule
        sof = tb.first_strobe(cycle, speed)
        departure = tb.first_strobe(sof + tb.L_LAUNCH[speed], speed)
        stimulus.frame(ingress, sof - RESET_CYCLES, runt(ingress, egress, size, tag), lane=lane,
                       fcs=False)
        old = mode[egress]
        new = (old + 1 + rng.randrange(2)) % 3
        mode[egress] = new
        commit = departure - offset - WRITE_LEAD - RESET_CYCLES
        stimulus.write(reg.port_reg(egress, reg.PORT_CFG), config_value(speed, new),
                       cycle=commit - SHADOW_BEFORE)
        stimulus.write(reg.COMMIT, 1, cycle=commit)
        sequence.append({"tag": tag, "egress": egress, "old": old, "new": new, "size": size,
                         "lane": lane, "speed": speed})
        cycle = sof + SPACING + rng.randrange(5)
    stimulus.notes["sequence"] = sequence
    stimulus.notes["max_cycles"] = cycle + 20000
    stimulus.drain = 2000
    return stimulus


def commit_cycles(log):
    """Write cycle of every COMMIT, in order."""
    cycles = []
    for index, (_, done, address, data, _) in enumerate(log.writes):
        if address == reg.COMMIT and data & 1:
            taken = log.write_taken[index] if index < len(log.write_taken) else None
            cycles.append(done - 2 if taken is None else taken)
    return cycles


def check(tally, expected, log, matcher, scenario):
    """Each runt left stomped on its launch strobe with the trailer mode the rule gives, and the
    sweep reached both sides of the rule for every speed, lane and size."""
    sequence = scenario["notes"]["sequence"]
    commits = commit_cycles(log)
    setup = len(commits) - len(sequence)
    tally.check("sweep", setup >= 1, f"{len(commits)} COMMITs for {len(sequence)} trials")
    # Each runt is found on its egress by its source address, whether or not it matched the
    # model's bytes
    by_source = {}
    for frame in log.tx:
        if len(frame.data) >= 12:
            by_source.setdefault((frame.port, frame.data[6:12]), []).append(frame)
    reached = {}
    failed = {}
    for index, trial in enumerate(sequence):
        ident = trial["tag"]
        write = commits[setup + index] if setup + index < len(commits) else None
        ingress, sof, _ = log.rx.get(ident, (None, None, None))
        sa = bytes.fromhex(expected.frames[ident]["data"])[6:12]
        frames = [frame for frame in by_source.get((trial["egress"], sa), [])
                  if sof is not None and sof <= frame.cycle <= sof + 40]
        if len(frames) != 1 or write is None:
            tally.check("runt-set", False, f"runt {ident} ({trial['size']} bytes to port "
                        f"{trial['egress']}) left {len(frames)} times")
            continue
        frame = frames[0]
        offset = frame.cycle - write
        wanted = trial["new"] if offset >= APPLIES_AFTER else trial["old"]
        growth = len(frame.data) - trial["size"]
        found = [mode for mode, extra in TRAILER_GROWTH.items() if extra == growth]
        launch = tb.first_strobe(sof + tb.L_LAUNCH[trial["speed"]], trial["speed"])
        tally.check("runt-stomp", frame.error and frame.cycle == launch,
                    f"runt {ident}: /S/ at {frame.cycle} against launch {launch}, "
                    f"error {frame.error}")
        ok = tally.check("runt-set", found == [wanted], f"runt {ident} ({trial['size']} bytes, "
                         f"{'25G' if trial['speed'] else '10G'}, lane {trial['lane']}) to port "
                         f"{trial['egress']}: /S/ strobe {offset} cycles after the COMMIT's "
                         f"write cycle, left with trailer mode {found}, the rule gives {wanted} "
                         f"(old {trial['old']}, new {trial['new']})")
        key = (trial["speed"], trial["lane"], trial["size"])
        reached.setdefault(key, set()).add(offset)
        if not ok:
            failed.setdefault(("25G" if trial["speed"] else "10G", trial["size"]), []).append(
                offset)
    for speed in (SPEED_25G, SPEED_10G):
        for lane in LANES:
            for size in SIZES:
                near = reached.get((speed, lane, size), set())
                missing = sorted(set(range(APPLIES_AFTER - 3, APPLIES_AFTER + 4)) - near)
                tally.check("sweep-reached", not missing, f"{size}-byte runts at "
                            f"{'25G' if speed else '10G'} from lane {lane}: no /S/ strobe at "
                            f"{missing} cycles after the COMMIT's write cycle")
    spans = {key: (min(value), max(value)) for key, value in reached.items()}
    low = min((span[0] for span in spans.values()), default=None)
    high = max((span[1] for span in spans.values()), default=None)
    print(f"runt trials {len(sequence)}, /S/ strobe less COMMIT write cycle from {low} to {high}")
    print("offsets of the runts that left with the wrong set, by speed and size: "
          + ", ".join(f"{speed} {size} bytes {sorted(offsets)}"
                      for (speed, size), offsets in sorted(failed.items())))
