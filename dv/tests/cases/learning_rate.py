"""New source addresses below, at and above the guaranteed learn rate, then learns that meet a
CPU insert of their entry or follow a station to another port."""

from common import configure, frame_cycles, new_case
from model import packets
from model import registers as reg
from model.learning import EVENT_LEARNED, decode_event

LEARNERS = tuple(range(8))
VLAN_BASE = 300
# Waves of (learners, cycles between new addresses over all of them, addresses per learner,
# whether requests may be lost). Learning is lossless up to one new address every 3 cycles
# summed over all ports, so the first two waves lose nothing. The engine's peak of one every
# 2 cycles, and back to back frames on every port, may lose requests, which must then be
# counted.
WAVES = (
    ("below the rate", (4, 10, 150), False),
    ("at the rate", (5, 3, 120), False),
    ("at the engine's peak", (5, 2, 120), True),
    ("above the rate", (8, 1, 120), True),
)
SIZE = 64
RACE_OFFSETS = range(-12, 13, 3)
RACE_PORT = 5
# A station that moves between two ports of a shared VLAN soon after its first frame
MOVE_VLAN = 399
MOVE_PORTS = (6, 7)
MOVE_GAPS = (12, 16, 20, 30, 60)


def address(phase, learner, index):
    return packets.mac(0x20_0000 + phase * 0x10_0000 + learner * 0x1_0000 + index)


def send_wave(stimulus, rng, phase, wave, tag, lossy):
    """Frames from the wave's learners in turn, each with a new source address."""
    learners, spacing, count = wave
    unknown = packets.mac(0x5_5556)
    interval = max(spacing * learners, frame_cycles(SIZE, 1))
    cycle = 100
    for index in range(count):
        for learner in range(learners):
            data = packets.test_frame(unknown, address(phase, learner, index), SIZE, tag)
            stimulus.frame(LEARNERS[learner], cycle + learner * spacing, data,
                           lane=rng.choice((0, 8)))
            stimulus.frames[-1]["learn_lossy"] = lossy
            stimulus.frames[-1]["learn_wave"] = phase
            tag += 1
        cycle += interval
    return tag, cycle


def read_drops(stimulus, cycle):
    stimulus.read(reg.SA_DROPS, cycle=cycle, check=False)
    stimulus.read(reg.LEARN_DROPS, check=False)
    stimulus.read(reg.EVENT_DROPS, check=False)


def table_polls(stimulus):
    return sum(1 for command in stimulus.commands
               if command[0] == "poll" and command[3] == reg.TBL_STATUS)


def build(seed, ports=8):
    stimulus, rng = new_case("learning_rate", ports, seed)
    per_port = {port: {"learn": 1 if port in LEARNERS else 0} for port in range(ports)}
    for learner in LEARNERS:
        per_port[learner]["vid"] = VLAN_BASE + learner
    configure(stimulus, per_port=per_port)
    # Alone in its VLAN, a learner's frames go nowhere but still teach
    for learner in LEARNERS:
        stimulus.vlan_write(VLAN_BASE + learner, 1 << learner, 0)
    members = sum(1 << port for port in MOVE_PORTS)
    stimulus.vlan_write(MOVE_VLAN, members, 0)
    stimulus.go()

    # The table is flushed after each wave so that no learn needs a cuckoo walk, which stops
    # new learns while it runs
    tag = 0
    for phase, (_, wave, lossy) in enumerate(WAVES):
        tag, end = send_wave(stimulus, rng, phase, wave, tag, lossy)
        read_drops(stimulus, end + 2000)
        stimulus.table_command(reg.TBL_OP_FLUSH_DYNAMIC, reg.TBL_UC)
        stimulus.go()

    # A new address learned on a learner while the CPU inserts it as static on another port.
    # Either order is allowed, so the insert's status and the learned event are judged here.
    races = []
    cycle = 200
    for offset in RACE_OFFSETS:
        learner = LEARNERS[len(races) % len(LEARNERS)]
        sa = address(len(WAVES), learner, len(races))
        data = packets.test_frame(packets.mac(0x5_5557), sa, SIZE, tag)
        stimulus.frame(learner, cycle, data, lane=0)
        stimulus.frames[-1]["learn_race"] = True
        tag += 1
        value = int.from_bytes(packets.mac_bytes(sa), "big")
        stimulus.write(reg.TBL_VID, VLAN_BASE + learner, cycle=cycle - 200)
        stimulus.write(reg.TBL_KEY_LO, value & 0xFFFFFFFF)
        stimulus.write(reg.TBL_KEY_HI, value >> 32)
        stimulus.write(reg.TBL_PORT, RACE_PORT)
        # The frame ends about frame_cycles after its SOF; the insert lands around that end
        stimulus.write(reg.TBL_CMD, reg.TBL_OP_INSERT | (reg.TBL_UC << 4) | (1 << 8),
                       cycle=cycle + frame_cycles(SIZE, 1) + offset)
        polls = table_polls(stimulus)
        stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
        races.append({"mac": sa.replace(":", ""), "vid": VLAN_BASE + learner, "poll": polls})
        cycle += 1500

    # Learns of one address are applied in the order they were asked for, so a station seen on
    # one port and then the other ends on the second with a learned and a moved event
    stations = []
    first, second = MOVE_PORTS
    for gap in MOVE_GAPS:
        sa = address(len(WAVES) + 1, 0, len(stations))
        for port, at in ((first, cycle), (second, cycle + gap)):
            data = packets.test_frame(packets.mac(0x5_5558), sa, SIZE, tag, vid=MOVE_VLAN)
            stimulus.frame(port, at, data, lane=0)
            tag += 1
        stations.append(sa)
        cycle += 1500

    # Once settled, each raced entry is the static one the CPU inserted, and each moved
    # station is on the second port
    stimulus.go()
    for sa in stations:
        value = int.from_bytes(packets.mac_bytes(sa), "big")
        stimulus.write(reg.TBL_VID, MOVE_VLAN)
        stimulus.write(reg.TBL_KEY_LO, value & 0xFFFFFFFF)
        stimulus.write(reg.TBL_KEY_HI, value >> 32)
        stimulus.table_command(reg.TBL_OP_LOOKUP, reg.TBL_UC)
        stimulus.read(reg.TBL_STATUS)
        stimulus.read(reg.TBL_PORT)
    for race in races:
        value = int(race["mac"], 16)
        stimulus.write(reg.TBL_VID, race["vid"])
        stimulus.write(reg.TBL_KEY_LO, value & 0xFFFFFFFF)
        stimulus.write(reg.TBL_KEY_HI, value >> 32)
        stimulus.table_command(reg.TBL_OP_LOOKUP, reg.TBL_UC)
        stimulus.read(reg.TBL_STATUS)
        stimulus.read(reg.TBL_PORT)
    stimulus.notes["races"] = races
    stimulus.notes["table_status_own"] = [race["poll"] for race in races]
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Drop counters of each wave, event order, and the status of each raced insert."""
    drops = [(address, data) for _, _, address, data, _ in log.reads
             if address in (reg.SA_DROPS, reg.LEARN_DROPS, reg.EVENT_DROPS)]
    if len(drops) != 3 * len(WAVES):
        tally.check("learn-rate", False, f"{len(drops)} drop counter reads, "
                    f"{3 * len(WAVES)} expected")
        return
    learned = {}
    for beats in log.cpu_frames():
        if len(beats) == 1 and beats[0][1] >> 127:
            (kind, _, mac, _, _), _ = decode_event(beats[0][1])
            learned[mac] = learned.get(mac, 0) + (kind == EVENT_LEARNED)
    previous = {reg.SA_DROPS: 0, reg.LEARN_DROPS: 0, reg.EVENT_DROPS: 0}
    for phase, (name, wave, lossy) in enumerate(WAVES):
        counters = dict(drops[3 * phase:3 * phase + 3])
        lost = {counter: counters[counter] - previous[counter] for counter in counters}
        previous = counters
        macs = {bytes.fromhex(frame["data"])[6:12] for frame in scenario["frames"]
                if frame.get("learn_wave") == phase}
        taught = sum(1 for mac in macs if learned.get(mac))
        dropped = lost[reg.SA_DROPS] + lost[reg.LEARN_DROPS]
        every = max(wave[0] * wave[1], frame_cycles(SIZE, 1)) / wave[0]
        print(f"{name}, {wave[0]} learners with one new address every {every:g} cycles: "
              f"{len(macs)} requests, {taught} learned, SA_DROPS {lost[reg.SA_DROPS]}, "
              f"LEARN_DROPS {lost[reg.LEARN_DROPS]}, EVENT_DROPS {lost[reg.EVENT_DROPS]}")
        tally.check("learn-rate", lost[reg.EVENT_DROPS] == 0, f"{name}: events dropped, so the "
                    "outcomes cannot be counted")
        if not lossy:
            tally.check("learn-rate", dropped == 0, f"{name}: SA_DROPS "
                        f"{lost[reg.SA_DROPS]}, LEARN_DROPS {lost[reg.LEARN_DROPS]}")
        tally.check("learn-rate", taught + dropped == len(macs), f"{name}: {taught} learned "
                    f"and {dropped} counted as dropped for {len(macs)} requests")

    # Each port's requests pass one slot and the learn queue in order, so its learned events
    # follow the order of its frames
    position = {}
    for frame in scenario["frames"]:
        position[bytes.fromhex(frame["data"])[6:12]] = (frame["port"], frame["id"])
    last = {}
    out_of_order = 0
    for beats in log.cpu_frames():
        if len(beats) == 1 and beats[0][1] >> 127:
            (kind, _, mac, port, _), _ = decode_event(beats[0][1])
            if kind != EVENT_LEARNED or position.get(mac, (None,))[0] != port:
                continue
            ident = position[mac][1]
            out_of_order += ident < last.get(port, -1)
            last[port] = max(ident, last.get(port, -1))
    tally.check("learn-order", out_of_order == 0, f"{out_of_order} learned events came before "
                "an event of an earlier frame of the same port")

    polls = [poll for poll in log.polls if poll[2] == reg.TBL_STATUS]
    for race in scenario["notes"]["races"]:
        if race["poll"] >= len(polls):
            tally.check("learn-race", False, f"no status poll for the insert of {race['mac']}")
            continue
        status = (polls[race["poll"]][3] >> 2) & 7
        tally.check("learn-race", status in (reg.TBL_OK, reg.TBL_EXISTS),
                    f"insert of {race['mac']} racing its learn ended with status {status}")
