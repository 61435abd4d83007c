"""Set-up shared by the top-level cases."""

import random

from model import packets
from model import registers as reg
from model import speed as speed_rule
from model.stimulus import Stimulus
from model import timebase as tb

SPEED_10G = tb.SPEED_10G
SPEED_25G = tb.SPEED_25G
WIRE_EXTRA = 8 + 12
COUNTERS = ("rx_frames", "tx_frames", "drop_fcs", "drop_runt", "drop_code", "tx_stomped")


def new_case(name, num_ports, seed, speeds=None):
    stimulus = Stimulus(name, num_ports, seed)
    for port in range(num_ports):
        stimulus.set_speed(port, (speeds or {}).get(port, SPEED_25G))
    return stimulus, random.Random(seed)


def configure(stimulus, mtu=None, **settings):
    """Wait for init, set every port (learning off) and commit."""
    stimulus.wait_init()
    for port in range(stimulus.num_ports):
        values = dict(settings.get("per_port", {}).get(port, {}))
        values.setdefault("speed", stimulus.pcs[port]["speed"])
        values.setdefault("cut", settings.get("cut", 1))
        values.setdefault("trailer", settings.get("trailer", 0))
        values.setdefault("ptp", settings.get("ptp", 0))
        values.setdefault("learn", 0)
        if mtu is not None:
            values.setdefault("mtu", mtu)
        stimulus.port_config(port, **values)
    stimulus.commit()


def frame_cycles(length, speed):
    return int((length + WIRE_EXTRA) / tb.bytes_per_cycle(speed)) + 2


def station(port):
    """MAC of the station behind an egress port."""
    return packets.mac(0x100 + port)


def source(port, index=0):
    """Source MAC of traffic from an ingress; never used as a destination."""
    return packets.mac(0x10000 + port * 0x100 + index, prefix=0x06)


def unicast_entries(stimulus, ports, vid=1):
    for port in ports:
        stimulus.uc_insert(vid, packets.mac_bytes(station(port)), port)


def early_verdict_ingress(stimulus, rng, ingress, mtu, egresses):
    """A 25G ingress at a random receive phase whose frames may end before their decision,
    with the stations behind the egresses in the table. Starts traffic."""
    stimulus.set_speed(ingress, SPEED_25G, rx_phase=rng.randrange(tb.PATTERN_PERIOD))
    stimulus.notes["verdict_before_decision"] = True
    # Runs on past a bound checker's report, so that every trial is seen
    stimulus.notes["error_limit"] = 1000
    configure(stimulus, per_port={ingress: {"mtu": mtu}})
    unicast_entries(stimulus, egresses)
    stimulus.go()


def cpu_stalls(stimulus, rng, length, spells):
    """Cycles the CPU's m_axis_tready through the spells from cycle 200 until length, then takes
    every beat. A spell is (percent of beats taken, range of its length in cycles, chance); a
    spell with a chance below 1 is drawn for on each pass and otherwise left out."""
    cycle = 200
    while cycle < length:
        for percent, cycles, chance in spells:
            if chance < 1 and rng.random() >= chance:
                continue
            stimulus.cpu_ready(percent, cycle=cycle)
            cycle += rng.randrange(cycles.start, cycles.stop)
    stimulus.cpu_ready(100, cycle=length)


def cpu_waits(tally, log, scenario, arrivals):
    """Cycles from each listed CPU frame's end at its ingress to its header beat on m_axis,
    sorted, as (wait, frame, ingress). A frame that never arrived fails a check."""
    waits = []
    for ident in scenario["notes"]["cpu_frames"]:
        end = log.rx_end.get(ident)
        first = arrivals.get(ident)
        if end is None or first is None:
            tally.check("cpu-wait", False, f"CPU frame {ident} never reached the CPU")
            continue
        waits.append((first - end, ident, log.rx[ident][0]))
    if not waits:
        tally.check("cpu-wait", False, "no CPU copy was delivered")
    return sorted(waits)


def copy_departures(matcher):
    """{(frame, egress): (expected copy, departed frame)} of every matched copy."""
    return {(copy.frame_id, copy.egress): (copy, frame) for copy, frame in matcher.matched}


def tx_timing(log, scenario, egress):
    """Each port's PCS settings, then the transmit speed switches, the initial speeds and the
    egress's transmit phase, as speed.tail_strobe() takes them."""
    pcs = {int(port): values for port, values in scenario["pcs"].items()}
    initial = {port: values["speed"] for port, values in pcs.items()}
    return pcs, speed_rule.pattern_switches(log, "tx"), initial, pcs[egress]["tx_phase"]


def counter_reads(log):
    """(port, counter number, value) of every 64-bit counter read, in order."""
    reads = [read for read in log.reads if reg.CNT_BASE <= read[2] < reg.CNT_BASE + 0x4000]
    for low, high in zip(reads[0::2], reads[1::2]):
        if high[2] == low[2] + 4:
            port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
            yield port, offset // 8, low[3] | (high[3] << 32)


def counter_values(log):
    """{(port, counter name): value} of every 64-bit counter read, the last read of each."""
    values = {}
    for port, number, value in counter_reads(log):
        if number < len(reg.COUNTERS):
            values[(port, reg.COUNTERS[number])] = value
    return values
