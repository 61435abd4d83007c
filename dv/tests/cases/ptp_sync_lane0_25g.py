"""PTP event messages to 25G egresses with correction on, at rates below the line rate and in
short runs behind a long stored frame.

Two pairs send messages over Ethernet (untagged and tagged) and over UDP/IPv4 at a steady
share of the line rate, so each copy either takes the fast path, and leaves in lane 8 on the
model's cycle, or waits only for the copy ahead. Every correctionField and UDP checksum must
match the model. Two more pairs, whose ingress is store-and-forward, send a long plain frame
followed at once by a run of short messages, so the checker knows the messages to be whole in
the egress FIFO, with time for the first word to reach the framer, before the frame ahead
ends. Each such gap must be the shortest that the deficit idle count allows, and a message
whose shortest gap puts /S/ in lane 0 must start there.

The interface still lets a message over Ethernet start in lane 8 only at a 25G egress with
correction on, which costs the deficit idle count its line rate (design review row 20), and
lets a copy read from the buffer take lane 8 while its first word is not in the framer. This
case takes neither allowance for event messages that the checker knows to be ready.
"""

from common import configure, frame_cycles, new_case, source, station
from model import ethernet as eth
from model import packets
from model import timebase as tb

# Ingress, egress and the kinds of message each pair sends
RATE_PAIRS = ((0, 1, ("eth", "eth-tagged")),
              (2, 3, ("udp", "udp-tagged", "udp-no-checksum")))
BACKLOG_PAIRS = ((4, 5, ("eth", "eth-tagged")),
                 (6, 7, ("eth", "udp", "eth-tagged", "udp-tagged")))
RATES = (0.3, 0.45, 0.6)
PER_RATE = 60
SIZES = (64, 64, 65, 72, 96, 128, 200)
# Runs behind a long frame: its length, the messages after it and the spacing of the runs
LONG = 1518
RUN = 4
RUNS = 50
RUN_SPACING = 420
VLAN_BASE = 500
START = 40
# Gaps checked as ready before a message over Ethernet whose shortest start is in lane 0
LANE0_READY_MIN = 20
READY_MIN = 150


def message(kind, ingress, egress, tag, rng, size):
    """An event message of a random type to the egress station, so that it is unicast class."""
    message_type = rng.randrange(4)
    correction = rng.getrandbits(48)
    if rng.random() < 0.2:
        # Near the 48-bit carry, which the checksum update must take into account
        correction = 0x0000_FFFF_FFFF_0000 | rng.getrandbits(16)
    vid = VLAN_BASE + ingress if kind.endswith("tagged") else None
    if kind.startswith("eth"):
        data = packets.ptp_event_ethernet(source(ingress), tag, message_type, correction, vid=vid,
                                          length=size)
    else:
        checksum = 0 if kind == "udp-no-checksum" else None
        data = packets.ptp_event_udp(source(ingress), tag, message_type, correction, vid=vid,
                                     length=size, checksum=checksum)
    return packets.mac_bytes(station(egress)) + data[6:]


def build(seed, name="ptp_sync_lane0_25g", rate_pairs=RATE_PAIRS, backlog_pairs=BACKLOG_PAIRS,
          sizes=SIZES):
    stimulus, rng = new_case(name, 8, seed)
    per_port = {}
    for ingress, egress, _ in rate_pairs + backlog_pairs:
        per_port[ingress] = {"vid": VLAN_BASE + ingress}
        per_port[egress] = {"ptp": 1}
    for ingress, _, _ in backlog_pairs:
        per_port[ingress]["cut"] = 0
    configure(stimulus, per_port=per_port)
    for ingress, egress, _ in rate_pairs + backlog_pairs:
        stimulus.vlan_write(VLAN_BASE + ingress, (1 << ingress) | (1 << egress), 0)
        stimulus.uc_insert(VLAN_BASE + ingress, packets.mac_bytes(station(egress)), egress)
    stimulus.go()

    tag = 0
    for ingress, egress, kinds in rate_pairs:
        cycle = START + rng.randrange(tb.PATTERN_PERIOD)
        for rate in RATES:
            for _ in range(PER_RATE):
                data = message(rng.choice(kinds), ingress, egress, tag, rng, rng.choice(sizes))
                stimulus.frame(ingress, cycle, data, lane=rng.choice((-1, 0, 8)))
                tag += 1
                cycle += int(frame_cycles(len(data) + 4, tb.SPEED_25G) / rate)
            cycle += 300

    # Every frame of a run is due at once, so the receive model sends them back to back
    for ingress, egress, kinds in backlog_pairs:
        cycle = START + rng.randrange(tb.PATTERN_PERIOD)
        for _ in range(RUNS):
            data = packets.test_frame(station(egress), source(ingress), LONG, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((-1, 0, 8)))
            tag += 1
            for _ in range(RUN):
                data = message(rng.choice(kinds), ingress, egress, tag, rng, rng.choice(sizes))
                stimulus.frame(ingress, cycle, data)
                tag += 1
            cycle += RUN_SPACING + rng.randrange(tb.PATTERN_PERIOD)
    stimulus.notes["ptp_lane0"] = True
    stimulus.notes["max_cycles"] = 200_000
    stimulus.drain = 4000
    return stimulus


def corrected(tally, expected, matcher):
    """Every event message left with correction on, and some on the fast path."""
    events = fast = 0
    lanes = {0: 0, 8: 0}
    for copy, frame in matcher.matched:
        parsed = eth.Parsed(frame.data)
        if not parsed.ptp_event:
            continue
        events += 1
        lanes[frame.lane] += 1
        if copy.fixed_cycle is not None:
            fast += 1
            tally.check("ptp-fast-lane", frame.lane == 8, f"frame {copy.frame_id} on port "
                        f"{copy.egress} took the fast path and left in lane {frame.lane}")
        tally.check("ptp-corrected", copy.ptp and copy.ptp_ok, f"frame {copy.frame_id} on port "
                    f"{copy.egress} left without correction in the model")
    wanted = sum(1 for record in expected.frames.values()
                 if eth.Parsed(bytes.fromhex(record["data"])).ptp_event)
    tally.check("ptp-corrected", events == wanted, f"{events} event messages left whole, "
                f"{wanted} sent")
    print(f"event messages: {events} of {wanted}, {fast} on the fast path, lanes {lanes}")
    return fast


def ready_reached(tally, matcher, total_minimum):
    """Ready gaps were found, and each event message among them whose shortest gap starts it
    in lane 0 left in lane 0."""
    checked = getattr(matcher, "ready_checked", [])
    tally.check("gap-ready-reached", len(checked) >= total_minimum,
                f"only {len(checked)} gaps found before a copy known to be ready")
    counts = {}
    for copy, frame, allowed, starts in checked:
        parsed = eth.Parsed(frame.data)
        if not parsed.ptp_event or starts[0] != 0:
            continue
        kind = "Ethernet" if parsed.udp_offset is None else "UDP"
        total, lane0 = counts.get(kind, (0, 0))
        counts[kind] = (total + 1, lane0 + (frame.lane == 0))
        tally.check("ptp-lane0", frame.lane == 0 and frame.gap == allowed[0],
                    f"port {frame.port} cycle {frame.cycle}: event message over {kind} (frame "
                    f"{copy.frame_id}) ready with a lane-0 start at gap {allowed[0]}, left in "
                    f"lane {frame.lane} after a gap of {frame.gap}")
    print(f"gaps checked as ready: {len(checked)}; event messages whose shortest gap gives "
          f"lane 0, and those that took it: {counts}")
    return counts


def check(tally, expected, log, matcher, scenario):
    """Corrections everywhere, fast-path copies on the model's cycle, and ready event messages
    in lane 0 wherever the shortest gap gives it."""
    fast = corrected(tally, expected, matcher)
    tally.check("ptp-fast", fast > 0, "no event message took the fast path")
    counts = ready_reached(tally, matcher, READY_MIN)
    reached = counts.get("Ethernet", (0, 0))[0]
    tally.check("gap-ready-reached", reached >= LANE0_READY_MIN,
                f"only {reached} ready messages over Ethernet had a lane-0 start")
