"""Copies cut through from the buffer beside bypass frames of the same ingress."""

import math

from common import COUNTERS, SPEED_10G, SPEED_25G, configure, frame_cycles, new_case, source
from common import station
from model import packets
from model import registers as reg
from model import timebase as tb

PREFILL_MAX = 224
# Prefill slope k / 16 by ingress and egress speed
SLOPE = {(SPEED_25G, SPEED_25G): 12, (SPEED_25G, SPEED_10G): 10, (SPEED_10G, SPEED_25G): 7,
         (SPEED_10G, SPEED_10G): 1}
# Ingress, the port its long frame meets busy, the port that makes it busy, the slower port
# of its group, and the idle port of its bypass frames
PLANS = ((0, 2, 3, 4, 1), (4, 5, 6, None, 7))
GROUP = {0: 0xE1440000, 4: 0xE1440004}
MTUS = (1518, 9216)


def prefill_words(mtu, ingress_speed, egress_speed):
    words = (mtu + 31) >> 4
    return min(words, -(-words * SLOPE[(ingress_speed, egress_speed)] // 16) + 8, PREFILL_MAX)


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("buffered_cut_prefill", 8, seed, speeds)
    configure(stimulus, mtu=MTUS[0])
    for ingress, busy, blocker, slow, idle in PLANS:
        ports = (1 << busy) | ((1 << slow) if slow is not None else 0)
        stimulus.mc_insert(1, GROUP[ingress], ports)
        for port in (busy, idle):
            stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag = 0
    cycle = 20
    for mtu in MTUS:
        if mtu != MTUS[0]:
            for port in range(stimulus.num_ports):
                stimulus.write(reg.port_reg(port, reg.PORT_MTU), mtu, cycle=cycle)
            stimulus.commit()
            cycle += 200
        for repeat in range(3):
            end = cycle
            for ingress, busy, blocker, slow, idle in PLANS:
                speed = stimulus.pcs[ingress]["speed"]
                size = mtu if repeat else rng.randrange(mtu // 2, mtu)
                # A short frame holds the port for a moment
                data = packets.test_frame(station(busy), source(blocker), 128, tag)
                stimulus.frame(blocker, cycle, data, lane=0)
                tag += 1
                start = cycle + rng.randrange(2, 6)
                if slow is not None and repeat == 2:
                    data = packets.multicast_frame(GROUP[ingress], source(ingress), size, tag)
                else:
                    data = packets.test_frame(station(busy), source(ingress), size, tag)
                stimulus.frame(ingress, start, data, lane=rng.choice((0, 8)))
                tag += 1
                # Bypass frames right behind it on the same ingress
                at = start + frame_cycles(size, speed)
                for _ in range(6):
                    data = packets.test_frame(station(idle), source(ingress, 1), 64, tag)
                    stimulus.frame(ingress, at, data)
                    tag += 1
                    at += frame_cycles(64, speed) + rng.randrange(4)
                end = max(end, at)
            cycle = end + 3 * frame_cycles(mtu, SPEED_10G) // 2 + 400
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=cycle)
    stimulus.notes["max_cycles"] = 800_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each copy read from the buffer before its end leaves whole, and not before its prefill
    words can have arrived at the ingress pins."""
    buffered = 0
    for copy, frame in matcher.matched:
        if copy.fixed_cycle is not None or copy.store_after is not None:
            continue
        if copy.ingress >= scenario["num_ports"] or len(copy.body) < 512:
            continue
        length = len(copy.body) + 4
        speed_in, speed_out = copy.ingress_speed, copy.egress_speed
        words = prefill_words(copy.ingress_mtu, speed_in, speed_out) - 1
        arrival = copy.sof_cycle + math.ceil((8 + 16 * words) / tb.bytes_per_cycle(speed_in))
        arrival = min(arrival, log.rx_end.get(copy.frame_id, arrival))
        buffered += 1
        tally.check("prefill", frame.cycle >= arrival and not frame.error,
                    f"frame {copy.frame_id} {copy.ingress}->{copy.egress}, {length} bytes: "
                    f"left at {frame.cycle}, prefill words arrive at {arrival}, error "
                    f"{frame.error}")
        print(f"  {copy.ingress}->{copy.egress} {length} bytes: /S/ out "
              f"{frame.cycle - copy.sof_cycle} cycles after SOF, prefill arrives after "
              f"{arrival - copy.sof_cycle}")
    tally.check("prefill", buffered >= 12, f"only {buffered} copies cut through from the buffer")
