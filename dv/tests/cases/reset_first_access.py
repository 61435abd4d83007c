"""Every reset alone and in traffic, then an access on each interface in the cycle after."""

from common import SPEED_10G, configure, frame_cycles, new_case, source, station, unicast_entries
from model import packets
from model import registers as reg
from model import timebase as tb

SYNC_CYCLES = 2
STOP_CYCLES = 300
# Kind, port, start, and the ports that send into and receive from it
STOPS = (
    ("soft", 1, 200, 0, 0),
    ("disable", 5, 1200, 4, 4),
    ("cpu", 8, 2200, 0, 0),
    ("soft", 2, 4200, 3, 3),
    ("disable", 6, 5400, 7, 7),
    ("cpu", 8, 6600, 1, 1),
)
TRAFFIC = (3200, 7600)
RESET_TRAFFIC_END = 1150
BLOCK_RESET_AT = 1200


def setup(stimulus):
    configure(stimulus)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.uc_insert(1, packets.mac_bytes(station(stimulus.num_ports)), stimulus.num_ports)


def traffic(stimulus, rng, start, end, tag, holes=()):
    """Pairs of ports exchange frames, and ports 0 and 4 send to the CPU now and then. No frame
    is on a port inside one of its holes (port, first cycle, last cycle)."""
    for ingress in range(stimulus.num_ports):
        speed = stimulus.pcs[ingress]["speed"]
        cycle = start + rng.randrange(30)
        while cycle < end:
            size = rng.choice((64, 128, 512, 1518))
            egress = ingress ^ 1
            if ingress in (0, 4) and rng.random() < 0.3:
                egress = stimulus.num_ports
            finish = cycle + frame_cycles(size, speed) + 20
            blocking = [last for port, first, last in holes
                        if port in (ingress, egress) and cycle <= last and finish >= first]
            if blocking:
                cycle = max(blocking) + 1
                continue
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((-1, 0, 8)))
            tag += 1
            cycle += frame_cycles(size, speed) + rng.randrange(10, 150)
    return tag


def first_accesses(stimulus, port, sender, receiver, at, tag):
    """One access on every interface of a port, all due in the same cycle."""
    cpu = stimulus.num_ports
    stimulus.read(reg.port_reg(port, reg.PORT_CTRL), cycle=at)
    if port == cpu:
        stimulus.inject(at, 1 << 2, packets.test_frame(station(2), source(cpu), 128, tag)[:124])
        data = packets.test_frame(station(cpu), source(sender), 100, tag + 1)
        stimulus.frame(sender, at, data)
        return tag + 2
    data = packets.test_frame(station(receiver), source(port), 64, tag)
    stimulus.frame(port, at, data)
    data = packets.test_frame(station(port), source(sender, 1), 64, tag + 1)
    stimulus.frame(sender, at, data)
    return tag + 2


def block_first_accesses(stimulus, at, tag):
    stimulus.read(reg.VERSION, cycle=at)
    stimulus.read(reg.FORWARD_CTRL)
    stimulus.read(reg.DEVICE_ID)
    stimulus.frame(0, at, packets.test_frame(station(1), source(0), 64, tag), must=False)
    stimulus.frame(4, at, packets.test_frame(station(5), source(4), 64, tag + 1), must=False)
    stimulus.inject(at, 1 << 3, packets.test_frame(station(3), source(8), 200, tag + 2)[:196])
    return tag + 3


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("reset_first_access", 8, seed, speeds)
    stimulus.notes["strict_restart"] = True
    setup(stimulus)
    stimulus.go()

    # Port stops alone, then in traffic, which leaves the ports of each first access idle
    holes = []
    for _, port, start, sender, receiver in STOPS:
        release = start + STOP_CYCLES
        holes += [(used, release - 20, release + 40) for used in (port, sender, receiver)]
    tag = traffic(stimulus, rng, *TRAFFIC, 0, holes=holes)
    for kind, port, start, sender, receiver in STOPS:
        control = reg.port_reg(port, reg.PORT_CTRL)
        stimulus.write(control, 0 if kind == "disable" else 0x3, cycle=start)
        stimulus.write(control, 0x1, cycle=start + STOP_CYCLES)
        # The write answers two cycles after it is issued on an idle bus
        tag = first_accesses(stimulus, port, sender, receiver, start + STOP_CYCLES + 3, tag)

    # Block reset alone, once the traffic is over
    stimulus.read(reg.VERSION, cycle=TRAFFIC[1] + 2000)
    stimulus.go()
    stimulus.block_reset(100, length=10)
    tag = block_first_accesses(stimulus, 110 + SYNC_CYCLES, tag)
    setup(stimulus)

    # Block reset in traffic
    stimulus.go()
    # Ports 0 and 4 fall quiet before the reset, so their first frames after it start on time
    quiet = [(port, BLOCK_RESET_AT - 450, BLOCK_RESET_AT + 60) for port in (0, 4)]
    tag = traffic(stimulus, rng, 20, RESET_TRAFFIC_END, tag, holes=quiet)
    stimulus.block_reset(BLOCK_RESET_AT, length=10)
    tag = block_first_accesses(stimulus, BLOCK_RESET_AT + 10 + SYNC_CYCLES, tag)
    setup(stimulus)
    stimulus.go()
    traffic(stimulus, rng, 20, 800, tag)
    return stimulus


def check(tally, expected, log, matcher, scenario):
    cpu = scenario["num_ports"]
    speeds = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}

    # Block resets: nothing taken inside, the first access taken in the first cycle after
    for start, release in log.resets[1:]:
        ready = release + SYNC_CYCLES
        early = [cycle for cycle, _ in log.taken if start <= cycle < ready]
        tally.check("block-reset", not early, f"register bus took accesses at {early} in reset")
        first = [issue for issue, _, _, _, _ in log.reads if issue >= release]
        tally.check("block-reset", bool(first) and first[0] == ready,
                    f"first read after the reset ending at {release} issued at {first[:1]}")
        taken = [cycle for cycle, _ in log.taken if cycle >= release]
        tally.check("block-reset", bool(taken) and taken[0] == ready,
                    f"first access after the reset ending at {release} taken at {taken[:1]}, "
                    f"expected {ready}")
        bound = [first_poll for begin, first_poll in expected.init_windows if begin == release]
        tally.check("block-reset", bool(bound), f"no poll shows init running after {release}")
        if not bound:
            continue
        accepted = [cycle for ident, cycle in log.injects.items() if start <= cycle < bound[0]]
        tally.check("block-reset", not accepted, f"injects taken at {accepted} before init_done")
        sent = [(frame.port, frame.cycle) for frame in log.tx if release + 4 < frame.cycle
                < bound[0]]
        tally.check("block-reset", not sent, f"frames sent at {sent[:4]} before init_done")
        beats = [beat[0] for beat in log.cpu_beats if release <= beat[0] < bound[0]]
        tally.check("block-reset", not beats, f"m_axis beats at {beats[:4]} before init_done")
        ignored = [ident for ident, (_, sof, _) in log.rx.items() if ready <= sof <= ready + 5]
        tally.check("block-reset", len(ignored) == 2 and all(
            expected.results[ident].get("ignored") for ident in ignored),
            f"frames {ignored} in the first cycles after {release} not modelled as ignored")

    # Port restarts: the frames and reads due right after land in the first cycle they can
    restarts = [(issue, done, address) for issue, done, address, data, _ in log.writes
                if reg.PORT_BASE <= address < reg.CNT_BASE and data == 1
                and (address - reg.PORT_BASE) % reg.PORT_STRIDE == reg.PORT_CTRL]
    tally.check("restart", len(restarts) == len(STOPS), f"{len(restarts)} restarts")
    for issue, done, address in restarts:
        port = (address - reg.PORT_BASE) // reg.PORT_STRIDE
        reads = [read for read in log.reads if read[2] == address and read[0] > done]
        tally.check("restart", bool(reads) and reads[0][0] == done + 1,
                    f"port {port}: read after the restart at {done} issued at {reads[:1]}")
        for ident, (rx_port, sof, _) in log.rx.items():
            if not done < sof <= done + 8:
                continue
            first = tb.first_strobe(done + 1, speeds[rx_port])
            tally.check("restart", sof in (first, tb.first_strobe(first + 1, speeds[rx_port])),
                        f"frame {ident} on port {rx_port} starts at {sof}, first strobe after "
                        f"the restart at {done} is {first}")
            tally.check("restart", not expected.results[ident].get("ignored"),
                        f"frame {ident} right after the restart of port {port} is ignored")
        if port == cpu:
            taken = [cycle for cycle in log.injects.values() if done < cycle <= done + 60]
            tally.check("restart", bool(taken), f"no inject taken right after the CPU restart "
                        f"at {done}")
