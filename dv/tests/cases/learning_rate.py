"""New source addresses at the guaranteed learn rate and above it, then a learn that meets a CPU
insert of the same entry."""

from common import configure, frame_cycles, new_case
from model import packets
from model import registers as reg
from model.learning import EVENT_LEARNED, decode_event

LEARNERS = (0, 1, 2, 3)
VLAN_BASE = 300
# One new address in every RATE_SPACING cycles over all learners, the rate that must be
# learned whole
RATE_SPACING = 10
PER_LEARNER = 150
# Above the rate the learners send back to back, so some requests may be lost and counted
FAST_SPACING = 3
FAST_PER_LEARNER = 120
SIZE = 64
RACE_OFFSETS = range(-12, 13, 3)
RACE_PORT = 5


def address(phase, learner, index):
    return packets.mac(0x20_0000 + phase * 0x10_0000 + learner * 0x1_0000 + index)


def send_wave(stimulus, rng, phase, spacing, count, tag, lossy):
    """Frames from every learner in turn, each with a new source address."""
    unknown = packets.mac(0x5_5556)
    interval = spacing * len(LEARNERS)
    cycle = 100
    for index in range(count):
        for position, learner in enumerate(LEARNERS):
            data = packets.test_frame(unknown, address(phase, learner, index), SIZE, tag)
            stimulus.frame(learner, cycle + position * spacing, data, lane=rng.choice((0, 8)))
            stimulus.frames[-1]["learn_lossy"] = lossy
            tag += 1
        cycle += max(interval, frame_cycles(SIZE, 1) + 1)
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
    stimulus.go()

    # At the rate: every address learned, nothing dropped
    tag, end = send_wave(stimulus, rng, 0, RATE_SPACING, PER_LEARNER, 0, lossy=False)
    read_drops(stimulus, end + 2000)
    stimulus.go()

    # Above the rate: every request learned or counted
    tag, end = send_wave(stimulus, rng, 1, FAST_SPACING, FAST_PER_LEARNER, tag, lossy=True)
    read_drops(stimulus, end + 2000)
    stimulus.go()

    # A new address learned on a learner while the CPU inserts it as static on another port.
    # Either order is allowed, so the insert's status and the learned event are judged here.
    races = []
    cycle = 200
    for offset in RACE_OFFSETS:
        learner = LEARNERS[len(races) % len(LEARNERS)]
        sa = address(2, learner, len(races))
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

    # Once settled, each raced entry is the static one on the CPU's port
    stimulus.go()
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
    """Drop counters at and above the rate, and the status of each raced insert."""
    drops = [(issue, address, data) for issue, _, address, data, _ in log.reads
             if address in (reg.SA_DROPS, reg.LEARN_DROPS, reg.EVENT_DROPS)]
    if len(drops) != 6:
        tally.check("learn-rate", False, f"{len(drops)} drop counter reads, 6 expected")
        return
    first = {address: data for _, address, data in drops[:3]}
    second = {address: data for _, address, data in drops[3:]}
    tally.check("learn-rate", first[reg.LEARN_DROPS] == 0 and first[reg.SA_DROPS] == 0,
                f"at one new address every {RATE_SPACING} cycles: SA_DROPS "
                f"{first[reg.SA_DROPS]}, LEARN_DROPS {first[reg.LEARN_DROPS]}")
    tally.check("learn-rate", second[reg.EVENT_DROPS] == 0, "events dropped, so the outcomes "
                "above the rate cannot be counted")

    fast_macs = set()
    for frame in scenario["frames"]:
        if frame.get("learn_lossy"):
            fast_macs.add(bytes.fromhex(frame["data"])[6:12])
    learned = 0
    for beats in log.cpu_frames():
        if len(beats) == 1 and beats[0][1] >> 127:
            (kind, _, mac, _, _), _ = decode_event(beats[0][1])
            learned += kind == EVENT_LEARNED and mac in fast_macs
    lost = (second[reg.SA_DROPS] - first[reg.SA_DROPS]) + \
        (second[reg.LEARN_DROPS] - first[reg.LEARN_DROPS])
    print(f"above the rate: {len(fast_macs)} requests, {learned} learned, {lost} dropped and "
          "counted")
    tally.check("learn-rate", learned + lost == len(fast_macs), f"{learned} learned and {lost} "
                f"counted as dropped for {len(fast_macs)} requests")

    polls = [poll for poll in log.polls if poll[2] == reg.TBL_STATUS]
    for race in scenario["notes"]["races"]:
        if race["poll"] >= len(polls):
            tally.check("learn-race", False, f"no status poll for the insert of {race['mac']}")
            continue
        status = (polls[race["poll"]][3] >> 2) & 7
        tally.check("learn-race", status in (reg.TBL_OK, reg.TBL_EXISTS),
                    f"insert of {race['mac']} racing its learn ended with status {status}")
