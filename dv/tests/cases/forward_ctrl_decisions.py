"""Flooding turned off and on again at every cycle around the two decisions of 10G frames."""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

INGRESS = 4
FAST = (5, 6, 7)
STORED = (0, 1, 2, 3)
# Flooding of unknown unicast on and off, the CPU left out of the flood by its VLAN
FLOOD = 0x25
NO_FLOOD = 0x24
# Cycles from a frame's SOF to the response of the write that clears flooding, which lands
# from before the early decision (cycle 7 to 9) to after the final one (cycle 13 or so)
OFFSETS = tuple(range(-8, 22))
SIZE = 256
PERIOD = 400
# The write's response comes two cycles after it is issued on an idle bus
RESPONSE = 2


def build(seed, ports=8):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("forward_ctrl_decisions", 8, seed, speeds)
    stimulus.notes["forward_either"] = True
    configure(stimulus)
    members = (1 << 8) - 1
    stimulus.vlan_write(1, members, members)
    stimulus.go()

    frames = []
    for index, offset in enumerate(OFFSETS):
        sof = 100 + index * PERIOD
        unknown = packets.mac(0x7000 + index)
        data = packets.test_frame(unknown, source(INGRESS), SIZE, index)
        frames.append(stimulus.frame(INGRESS, sof, data, lane=(0, 8)[index % 2], must=False))
        stimulus.write(reg.FORWARD_CTRL, NO_FLOOD, cycle=sof + offset - RESPONSE)
        stimulus.write(reg.FORWARD_CTRL, FLOOD, cycle=sof + 200)
    stimulus.notes["frames"] = frames
    address = reg.counter_reg(INGRESS, "decision_stomp")
    stimulus.read(address, cycle=100 + len(OFFSETS) * PERIOD + 500, check=False)
    stimulus.read(address + 4, check=False)
    stimulus.drain = 1000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each frame leaves by one pairing of the two values: flooded whole everywhere, not at
    all, launched and stomped at the 10G egresses with nothing stored, or only the stored
    copies. The stomps seen add up to CNT_DECISION_STOMP."""
    seen = {}
    for frame in log.tx:
        if len(frame.data) < 18:
            continue
        tag = int.from_bytes(frame.data[14:18], "big")
        seen.setdefault(tag, {})[frame.port] = frame
    outcomes = {}
    stomps = 0
    for tag, ident in enumerate(scenario["notes"]["frames"]):
        copies = seen.get(tag, {})
        fast = {("stomped" if copies[port].error else "whole") if port in copies else "none"
                for port in FAST}
        stored = {"sent" if port in copies and not copies[port].error else "none"
                  for port in STORED}
        stomps += sum(1 for port in FAST if port in copies and copies[port].error)
        if len(fast) != 1 or len(stored) != 1:
            tally.check("pairing", False, f"frame {ident}: 10G copies {sorted(fast)}, 25G "
                        f"copies {sorted(stored)}, not one outcome per kind of egress")
            continue
        outcome = (fast.pop(), stored.pop())
        tally.check("pairing", outcome in (("whole", "sent"), ("none", "none"),
                                           ("stomped", "none"), ("none", "sent")),
                    f"frame {ident}: 10G copies {outcome[0]}, 25G copies {outcome[1]}")
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
    reads = [data for _, _, address, data, _ in log.reads]
    tally.check("count", len(reads) == 2, f"{len(reads)} counter reads")
    if len(reads) == 2:
        value = reads[0] | (reads[1] << 32)
        tally.check("count", value == stomps, f"CNT_DECISION_STOMP reads {value}, {stomps} "
                    "stomped copies seen")
    print(f"outcomes by pairing: {outcomes}, stomped copies {stomps}")
