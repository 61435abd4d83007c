"""Source learning, a station move, aging with hit refresh and the events sent to the CPU."""

from common import SPEED_10G, configure, new_case, source
from model import packets
from model import registers as reg

VLAN_LEARN = 10
VLAN_SMALL = 20
LEARNERS = range(6)
PROBES = (6, 7)
PASS = 65536
# One frame at a time, so every source lookup is served
SIZE = 128


def station(name):
    return packets.mac(0x400 + "ABCDESVXZ".index(name))


def lookup(stimulus, name, cycle=0):
    value = int.from_bytes(packets.mac_bytes(station(name)), "big")
    stimulus.write(reg.TBL_VID, VLAN_LEARN, cycle=cycle)
    stimulus.write(reg.TBL_KEY_LO, value & 0xFFFFFFFF)
    stimulus.write(reg.TBL_KEY_HI, value >> 32)
    stimulus.table_command(reg.TBL_OP_LOOKUP, reg.TBL_UC)
    stimulus.read(reg.TBL_STATUS)
    stimulus.read(reg.TBL_PORT)


def build(seed):
    speeds = {port: SPEED_10G for port in PROBES}
    stimulus, rng = new_case("learning_aging", 8, seed, speeds)
    per_port = {port: {"vid": VLAN_LEARN, "learn": 1 if port in LEARNERS else 0}
                for port in range(8)}
    configure(stimulus, per_port=per_port)
    everyone = (1 << 8) - 1
    stimulus.vlan_write(VLAN_LEARN, everyone, everyone)
    stimulus.vlan_write(VLAN_SMALL, 0b11, 0b11)
    stimulus.uc_insert(VLAN_LEARN, packets.mac_bytes(station("S")), 5)
    stimulus.write(reg.AGING_PERIOD, 1)
    stimulus.go()
    unknown = station("Z")
    tag = 0

    def send(port, cycle, sa, da=unknown, **options):
        nonlocal tag
        data = packets.test_frame(da, sa, SIZE, tag, vid=options.pop("vid", None))
        stimulus.frame(port, cycle, data, lane=rng.choice((0, 8)), **options)
        tag += 1

    # Learned on their ports; C twice in a row gives one event
    send(0, 100, station("A"))
    send(1, 300, station("B"))
    send(2, 500, station("C"))
    send(2, 560, station("C"))

    # Nothing learned: a bad FCS, a port with learning off, group and zero sources,
    # a static entry, and a frame whose ingress is not in its VLAN
    bad = packets.test_frame(unknown, station("D"), SIZE, tag) + bytes(4)
    stimulus.frame(3, 800, bad, fcs=False)
    tag += 1
    send(6, 1000, station("E"))
    send(4, 1200, "03:00:00:00:04:99")
    send(4, 1400, "00:00:00:00:00:00")
    send(4, 1600, station("S"))
    send(7, 1800, station("V"), vid=VLAN_SMALL)
    stimulus.inject(2000, 1 << 1, packets.test_frame(unknown, station("X"), SIZE, tag)[:SIZE - 4])
    tag += 1

    # Probes from the ports that do not learn
    for index, name in enumerate("ABCDESVX"):
        probe = PROBES[index % 2]
        send(probe, 2600 + index * 300, source(probe), da=station(name))

    # Station A moves to port 3 and keeps sending there every 25,000 cycles, less
    # than half an aging pass, so its entry never ages
    move = 5000
    send(3, move, station("A"))
    send(6, move + 800, source(6), da=station("A"))
    # B and C are gone two passes and a margin after their last frame; A and S stay
    late = 2 * PASS + 8000
    refresh = move
    while refresh + 25000 < late:
        refresh += 25000
        send(3, refresh, station("A"))
    for index, name in enumerate("ABCS"):
        send(7, late + index * 300, source(7), da=station(name))

    # The table agrees, and a flush of the dynamic entries lets A be learned again
    commands = late + 2000
    for name in "ABS":
        lookup(stimulus, name, cycle=commands if name == "A" else 0)
    # The flush walks the whole table, so the frames after it count from its end
    stimulus.table_command(reg.TBL_OP_FLUSH_DYNAMIC, reg.TBL_UC)
    lookup(stimulus, "A")
    stimulus.go()
    send(6, 100, source(6), da=station("A"))
    send(3, 600, station("A"))
    send(7, 1600, source(7), da=station("A"))
    lookup(stimulus, "A", cycle=2000)
    return stimulus
