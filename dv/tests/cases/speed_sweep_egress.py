"""Egress speed committed across a copy's life, 10G to 25G and back, under traffic.

The sweep runs in rounds, each built around one COMMIT. In a trial round the COMMIT raises
egresses 1 and 3 from 10G to 25G and lowers egresses 5 and 7 from 25G to 10G, while a 10G
ingress sends to the first pair and a 25G ingress to the second, each frame at its own offset
from the COMMIT. A quiet round with no traffic then puts the four egresses back. Ingresses 0
and 4 are cut-through ports, which send on the fast path to an idle egress or, behind a lead
frame to the same egress, as a buffered cut-through copy. Ingresses 2 and 6 store and forward.
Unicast frames of the cut-through ports go to egress 1 or 5 and those of the others to egress 3
or 7, side by side in one round, and a multicast frame goes to both egresses of its side.

An offset counts from an event of the frame under test to the COMMIT's issue cycle, and the
COMMIT's committed set starts three cycles after its issue. The event is the frame's due cycle,
its end, or the cycle by which the prefill of a buffered cut-through copy at the ingress's own
speed has come in (speed_sweep.event_cycle). The schedule (speed_sweep.SCHEDULE) was chosen
from the copies' lives. A 64 or 65-byte copy lives for about 45 cycles from its due cycle, so
its offsets run from 8 before the due cycle to 45 after it, which holds the decision, the
fast-path grant, the hold window, the read and the /S/ of every copy and its /T/ at either
speed. At 64 bytes the fast-path and unicast stored trials take every cycle of that, the other
kinds every second or third cycle, and at 65 bytes every fourth to sixth. The long frames take
cycles around their events: the fast path every third cycle from 2 to 14 after the due cycle,
across the decision, the hold window from D to L - 1 and the launch strobe, buffered
cut-through copies a few cycles around the prefill (their read and /S/), and stored copies a
few cycles after the frame's end (their read and /S/). A 9,216-byte frame takes one cycle in
each of those windows. Denser steps did not fit the case's time: the 8-port testbench runs
about 350 cycles a second, and the schedule holds about 68,000 cycles.
"""

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, new_case, source, station
from model import packets
from speed_sweep import (SCHEDULE, Trial, check_launch, check_prefill,
                         check_reached, mtu_for, run_rounds, schedule_rounds)

# Ingress, unicast egress and changing egresses of each side, and the group of each side
SIDES = {"up": {"cut": 0, "stored": 2, "egresses": (1, 3), "group": 0xE1050501,
                "speed": SPEED_10G},
         "down": {"cut": 4, "stored": 6, "egresses": (5, 7), "group": 0xE1050502,
                  "speed": SPEED_25G}}


def make_trial(side, size, mode, multicast, offset):
    values = SIDES[side]
    ingress = values["stored" if mode == "stored" else "cut"]
    if multicast:
        def make(tag):
            return packets.multicast_frame(values["group"], source(ingress), size, tag)
    else:
        # Unicast copies of the store-and-forward ingress go to the other egress, so that
        # they run beside the cut-through ingress's copies
        egress = values["egresses"][mode == "stored"]

        def make(tag):
            return packets.test_frame(station(egress), source(ingress), size, tag)
    return Trial(ingress, values["speed"], size, mode == "cut", offset, make)


def plan():
    return schedule_rounds(SCHEDULE, SIDES, make_trial)


def build(seed, ports=8):
    speeds = {}
    for values in SIDES.values():
        for port in (values["cut"], values["stored"]) + values["egresses"]:
            speeds[port] = values["speed"]
    stimulus, rng = new_case("speed_sweep_egress", ports, seed, speeds)
    per_port = {values["stored"]: {"cut": 0} for values in SIDES.values()}
    configure(stimulus, mtu=mtu_for(SCHEDULE[0][0]), per_port=per_port)
    for values in SIDES.values():
        for port in values["egresses"]:
            stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
        stimulus.mc_insert(1, values["group"], sum(1 << port for port in values["egresses"]))
    stimulus.notes["speed_rule"] = True
    stimulus.notes["error_limit"] = 1000
    stimulus.go()

    changing = {port: (values["speed"], 1) for values in SIDES.values()
                for port in values["egresses"]}
    ingresses = [values[mode] for values in SIDES.values() for mode in ("cut", "stored")]
    end = run_rounds(stimulus, rng, plan(), changing, ingresses)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("speed_hold",
                                                                  "decision_stomp"),
                           cycle=end)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The sweep reached every window of the rule, and fast-path copies that leave at a new
    speed keep the launch rule."""
    check_reached(tally, expected, (("stored", "sent"), ("held", "held"), ("fast", "sent"),
                                    ("fast-new", "sent"), ("buffered", "sent"),
                                    ("raised", "sent"), ("stored-kept", "sent")))
    check_launch(tally, matcher)
    check_prefill(tally, expected, log, matcher, scenario)
    print(f"rounds: {scenario['notes']['rounds']}")
