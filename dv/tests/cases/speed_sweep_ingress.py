"""Ingress speed committed across its copies' lives, 10G to 25G and back, under traffic.

The sweep runs in rounds, each built around one COMMIT. In a trial round the COMMIT raises
ingresses 0 and 2 from 10G to 25G and lowers ingresses 4 and 6 from 25G to 10G, while each
sends a frame under test at its old speed, at its own offset from the COMMIT. A quiet round
with no traffic then puts the four ingresses back. Ingresses 0 and 4 are cut-through ports,
which send on the fast path to an idle egress of their speed or, behind a lead frame to the
same egress, as a buffered cut-through copy. Ingresses 2 and 6 store and forward. Unicast
frames go to an egress of the ingress's old speed from the cut-through ports (1 and 7) and of
the other speed from the others (3 and 5), and multicast frames to a 10G and a 25G egress (1
and 3 from the rising side, 5 and 7 from the falling one). Once the COMMIT is in force a rising
ingress sends the frame again and two 65-byte frames at 25G, which its buffer reads beside
the copies of the frame under test, since a rise of the receive speed keeps its frames off the
fast path for a while. A falling ingress sends nothing at 10G, so that its frames are never
held off the fast path by a rise of its receive speed, and takes offsets of 2 or more only,
so that its frame under test always starts at 25G.

Offsets come from the egress sweep's schedule (speed_sweep.SCHEDULE, which says how they were
chosen), with every second offset of its 64 and 65-byte rows, so that a short frame is swept
from 8 cycles before to 45 after its due cycle in steps of two to twelve cycles. A frame that
is already arriving keeps the receive settings it started with, so an ingress change moves
less of a copy's life than an egress change does. The long frames take the same windows around
the due cycle, the prefill and the frame's end as in the egress sweep.
"""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, new_case, source, station
from model import packets
from speed_sweep import (SCHEDULE, Trial, check_prefill, check_reached,
                         mtu_for, run_rounds, schedule_rounds)

SIDES = {"up": {"cut": 0, "stored": 2, "uc": {"cut": 1, "stored": 3}, "group": 0xE1050503,
                "egresses": (1, 3), "speed": SPEED_10G, "first": -8},
         "down": {"cut": 4, "stored": 6, "uc": {"cut": 7, "stored": 5}, "group": 0xE1050504,
                  "egresses": (5, 7), "speed": SPEED_25G, "first": 2}}
EGRESS_SPEEDS = {1: SPEED_10G, 3: SPEED_25G, 5: SPEED_10G, 7: SPEED_25G}
FOLLOW_SHORT = 2
# The egress sweep's schedule, with every second offset of the short frames, since an ingress
# change leaves a frame already arriving with the settings it started with
INGRESS_SCHEDULE = tuple((size, lanes, offsets[::2] if size <= 65 else offsets)
                         for size, lanes, offsets in SCHEDULE)


def make_trial(side, size, mode, multicast, offset):
    values = SIDES[side]
    if offset < values["first"]:
        return None
    kind = "stored" if mode == "stored" else "cut"
    ingress = values[kind]
    if multicast:
        def make(tag):
            return packets.multicast_frame(values["group"], source(ingress), size, tag)
    else:
        def make(tag):
            return packets.test_frame(station(values["uc"][kind]), source(ingress), size, tag)
    trial = Trial(ingress, values["speed"], size, mode == "cut", offset, make)
    trial.side = side
    return trial


def plan():
    return schedule_rounds(INGRESS_SCHEDULE, SIDES, make_trial)


def follow(trial, new_speed, tag):
    """A rising ingress sends the frame again and short frames at 25G after the COMMIT."""
    if trial.side != "up":
        return []
    frames = [(trial.make(tag), 0)]
    egress = SIDES["up"]["uc"]["cut"]
    for index in range(FOLLOW_SHORT):
        data = packets.test_frame(station(egress), source(trial.ingress, 1), 65, tag + 1 + index)
        frames.append((data, 0))
    return frames


def build(seed, ports=8):
    speeds = dict(EGRESS_SPEEDS)
    for values in SIDES.values():
        speeds[values["cut"]] = values["speed"]
        speeds[values["stored"]] = values["speed"]
    stimulus, rng = new_case("speed_sweep_ingress", ports, seed, speeds)
    per_port = {values["stored"]: {"cut": 0} for values in SIDES.values()}
    configure(stimulus, mtu=mtu_for(SCHEDULE[0][0]), per_port=per_port)
    for port in EGRESS_SPEEDS:
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    for values in SIDES.values():
        stimulus.mc_insert(1, values["group"], sum(1 << port for port in values["egresses"]))
    stimulus.notes["speed_rule"] = True
    stimulus.notes["error_limit"] = 1000
    stimulus.go()

    changing = {}
    for values in SIDES.values():
        changing[values["cut"]] = (values["speed"], 1)
        changing[values["stored"]] = (values["speed"], 0)
    end = run_rounds(stimulus, rng, plan(), changing, sorted(changing), follow)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("speed_hold",
                                                                  "decision_stomp"),
                           cycle=end)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Frames leave on the pattern of their transmit set, buffered copies keep their prefill,
    and the rise of a receive speed held frames off the fast path."""
    check_reached(tally, expected, ())
    check_prefill(tally, expected, log, matcher, scenario)
    held = sum(1 for result in expected.results.values() if result.get("rise_blocked"))
    tally.check("sweep", held > 0, "no frame was held off the fast path by a receive speed rise")
    print(f"rounds: {scenario['notes']['rounds']}, frames held off the fast path after a rise "
          f"of their port's receive speed: {held}")
