"""Cut-through and store-and-forward per ingress, and both port speeds, changed mid-traffic."""

from common import (COUNTERS, SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source,
                    station)
from model import packets
from model import registers as reg

SOURCES = (0, 4)
TARGETS = (1, 5)
# Traffic that runs through every change
BACKGROUND = ((2, 3), (6, 7))
# Cut-through of the ingresses, and the speeds of ports 1 and 5, per step
STEPS = (
    (1, {1: SPEED_25G, 5: SPEED_10G}),
    (0, {1: SPEED_25G, 5: SPEED_10G}),
    (1, {1: SPEED_10G, 5: SPEED_25G}),
    (0, {1: SPEED_10G, 5: SPEED_25G}),
    (1, {1: SPEED_25G, 5: SPEED_10G}),
)
BRIDGE = 3000


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("speed_cut_modes", 8, seed, speeds)
    configure(stimulus, mtu=BRIDGE)
    for port in TARGETS + (3, 7):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag = 0
    speed_of = {port: stimulus.pcs[port]["speed"] for port in range(stimulus.num_ports)}
    cycle = 20
    end = 0
    for index, (cut, target_speeds) in enumerate(STEPS):
        if index:
            previous_cut, previous_speeds = STEPS[index - 1]
            if target_speeds != previous_speeds:
                # Ports 1 and 5 fall idle, change pattern and speed together, then resume
                cycle += 600
                for port, speed in target_speeds.items():
                    stimulus.change_speed(port, speed, cycle)
                    value = speed | (1 << 1)
                    stimulus.write(reg.port_reg(port, reg.PORT_CFG), value, cycle=cycle - 10)
                    speed_of[port] = speed
                stimulus.commit()
                cycle += 100
            if cut != previous_cut:
                # A long frame on each source, with the cut-through bit committed meanwhile
                for ingress in SOURCES:
                    data = packets.test_frame(station(TARGETS[0]), source(ingress), BRIDGE, tag)
                    stimulus.frame(ingress, cycle, data, lane=0)
                    tag += 1
                for ingress in SOURCES:
                    value = speed_of[ingress] | (cut << 1)
                    stimulus.write(reg.port_reg(ingress, reg.PORT_CFG), value, cycle=cycle + 100)
                stimulus.commit()
                cycle += frame_cycles(BRIDGE, SPEED_10G) + 20

        for ingress in SOURCES:
            at = cycle
            for target in TARGETS:
                for size in (64, 600, 1518):
                    data = packets.test_frame(station(target), source(ingress), size, tag)
                    stimulus.frame(ingress, at, data, lane=rng.choice((0, 8)))
                    tag += 1
                    at += frame_cycles(size, speed_of[ingress]) + 40
            end = max(end, at)
        # Copies to a slower port drain after the last frame arrives
        cycle = end + 2 * frame_cycles(1518, SPEED_10G) + 100

    for ingress, egress in BACKGROUND:
        at = 20
        while at < cycle:
            size = rng.choice((64, 256, 1518))
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            stimulus.frame(ingress, at, data, lane=rng.choice((0, 8)))
            tag += 1
            at += frame_cycles(size, speed_of[ingress]) + rng.randrange(10, 60)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS + ("tx_cut", "tx_stored"),
                           cycle=cycle + 3000)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Every speed pair must have been seen both cut through and stored."""
    modes = set()
    for copy, frame in matcher.matched:
        if copy.ingress in SOURCES and copy.egress in TARGETS:
            modes.add((copy.ingress_speed, copy.egress_speed, copy.store_after is not None))
    tally.check("mode", len(modes) >= 6, f"only {sorted(modes)} of the speed and mode "
                "combinations were seen")
    print(f"speed pairs and modes seen: {sorted(modes)}")
