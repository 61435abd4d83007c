"""A COMMIT of the trailer mode and PTP correction at every cycle offset around a COMMIT that
changes the same egress's speed, with PTP event messages leaving across both.

A copy takes the committed transmit set of the cycle four before the strobe that takes its /S/,
speed included, while the transmit model changes pattern at w + 7 or at the gap after the frame
on the wire. Each trial flips the speed of one egress (25G down to 10G behind a 25G ingress, or
10G up to 25G behind a 10G ingress, each flipping back in its next trial) and commits new
transmit settings for it some cycles before or after, or in the same COMMIT. A burst of event
messages from the ingress puts /S/ strobes on both sides of both COMMITs. Besides the model's
bytes, each copy is sorted by the trailer and correction it carries and must carry the set of the
settings COMMIT exactly when its /S/ strobe is six or more cycles after that COMMIT's write
cycle.
"""

from common import SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source
from model import registers as reg
from speed_sweep import check_launch, check_prefill, outcome_summary
from tx_commit_sweep import SETTINGS, carried, commit_writes, trial_message

# Ingress and changing egress of each side, and the egress's first speed
SIDES = ((0, 1, SPEED_25G), (4, 5, SPEED_10G))
VLAN_BASE = 800
# Cycles from the speed COMMIT's issue to the settings COMMIT's issue. Two writes (shadow and
# COMMIT) take about eight cycles on the bus, so offsets below that are not reachable apart from
# 0, where one COMMIT carries both changes.
DELTAS = (0,) + tuple(range(-16, -7)) + tuple(range(8, 17))
# Trials per side and offset, each with the burst at a random shift
SHIFTS = 3
SHIFT_RANGE = (-4, 8)
BURST = 6
APPLIES_AFTER = 6
SHADOW_BEFORE = 8
TRIAL = 420


def config_value(speed, trailer, ptp):
    return speed | (1 << 1) | (trailer << 2) | (ptp << 4)


def build(seed):
    speeds = {egress: speed for _, egress, speed in SIDES}
    speeds.update({ingress: speed for ingress, _, speed in SIDES})
    stimulus, rng = new_case("tx_settings_speed_sweep", 8, seed, speeds)
    per_port = {ingress: {"vid": VLAN_BASE + ingress} for ingress, _, _ in SIDES}
    configure(stimulus, per_port=per_port)
    for ingress, egress, _ in SIDES:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)
    stimulus.commit()
    stimulus.notes["speed_rule"] = True
    stimulus.notes["error_limit"] = 1000
    stimulus.go()

    trials = [(side, delta, rng.randrange(*SHIFT_RANGE)) for side in range(len(SIDES))
              for delta in DELTAS for _ in range(SHIFTS)]
    rng.shuffle(trials)
    speed = {egress: value for _, egress, value in SIDES}
    step = {egress: 0 for _, egress, _ in SIDES}
    sequence = []
    tag = 0
    cycle = 60
    for side, delta, shift in trials:
        ingress, egress, _ = SIDES[side]
        old = SETTINGS[(step[egress] - 1) % len(SETTINGS)] if step[egress] else (0, 0)
        new = SETTINGS[step[egress] % len(SETTINGS)]
        step[egress] += 1
        flipped = 1 - speed[egress]
        speed_commit = cycle + 40
        settings_commit = speed_commit + delta

        # The COMMITs in bus order, each behind its shadow write
        if delta == 0:
            writes = [(speed_commit, config_value(flipped, *new))]
        elif delta > 0:
            writes = [(speed_commit, config_value(flipped, *old)),
                      (settings_commit, config_value(flipped, *new))]
        else:
            writes = [(settings_commit, config_value(speed[egress], *new)),
                      (speed_commit, config_value(flipped, *new))]
        for at, value in writes:
            stimulus.write(reg.port_reg(egress, reg.PORT_CFG), value, cycle=at - SHADOW_BEFORE)
            stimulus.write(reg.COMMIT, 1, cycle=at)
        stimulus.change_speed_at_gap(egress, flipped, speed_commit)

        # The burst: the first copy's /S/ near the settings COMMIT's write cycle
        in_speed = stimulus.pcs[ingress]["speed"]
        due = settings_commit - 12 + shift
        first = None
        for _ in range(BURST):
            data = trial_message(rng, ingress, tag, VLAN_BASE + ingress)
            ident = stimulus.frame(ingress, due, data, lane=rng.choice((0, 8)))
            first = ident if first is None else first
            tag += 1
            due += frame_cycles(len(data) + 4, in_speed)
        sequence.append({"egress": egress, "old": list(old), "new": list(new), "delta": delta,
                         "frames": list(range(first, first + BURST)), "commits": len(writes),
                         "settings_index": 0 if delta < 0 else len(writes) - 1})
        speed[egress] = flipped
        cycle += TRIAL
    stimulus.notes["sequence"] = sequence
    stimulus.notes["max_cycles"] = cycle + 20000
    stimulus.drain = 3000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each copy carried the settings the rule gives, and the sweep reached both sides of the
    settings COMMIT at every offset from the speed COMMIT."""
    sequence = scenario["notes"]["sequence"]
    writes = commit_writes(tally, log)
    setup = len(writes) - sum(trial["commits"] for trial in sequence)
    tally.check("sweep", setup >= 1, f"{len(writes)} COMMITs for {len(sequence)} trials")
    sent = {int(ident): bytes.fromhex(record["data"]) for ident, record in expected.frames.items()}
    by_frame = {}
    for copy, frame in matcher.matched:
        by_frame[copy.frame_id] = frame
    position = setup
    reached = {}
    deltas = {}
    for trial in sequence:
        own = writes[position:position + trial["commits"]]
        position += trial["commits"]
        if len(own) != trial["commits"]:
            tally.check("sweep", False, "COMMITs missing from the log")
            break
        settings_write = own[trial["settings_index"]]
        speed_write = own[0 if trial["delta"] >= 0 else -1]
        deltas.setdefault(trial["delta"], set()).add(settings_write - speed_write)
        for ident in trial["frames"]:
            frame = by_frame.get(ident)
            if frame is None:
                tally.check("speed-set", False, f"frame {ident} to port {trial['egress']} has no "
                            "matching copy")
                continue
            offset = frame.cycle - settings_write
            wanted = tuple(trial["new"] if offset >= APPLIES_AFTER else trial["old"])
            found = carried(frame, sent[ident], len(sent[ident]))
            tally.check("speed-set", found == wanted, f"frame {ident} to port {trial['egress']}: "
                        f"/S/ strobe {offset} cycles after the settings COMMIT's write cycle and "
                        f"{frame.cycle - speed_write} after the speed COMMIT's, carried "
                        f"{found}, the rule gives {wanted}")
            reached.setdefault(trial["egress"], set()).add(offset)
    for _, egress, _ in SIDES:
        near = reached.get(egress, set())
        missing = sorted(set(range(APPLIES_AFTER - 2, APPLIES_AFTER + 3)) - near)
        tally.check("sweep-reached", not missing, f"port {egress}: no /S/ strobe at {missing} "
                    "cycles after a settings COMMIT")
    check_launch(tally, matcher)
    check_prefill(tally, expected, log, matcher, scenario)
    counts = outcome_summary(expected)
    print("speed rule outcomes: " + ", ".join(f"{kind} {outcome} {count}" for
                                             (kind, outcome), count in sorted(counts.items())))
    print("settings COMMIT write less speed COMMIT write, by planned offset: "
          + ", ".join(f"{delta}: {sorted(seen)}" for delta, seen in sorted(deltas.items())))
