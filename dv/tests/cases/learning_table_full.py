"""Learning fills the unicast table past its places, so later addresses meet a full table."""

from common import SPEED_10G, configure, new_case
from model import packets
from model import registers as reg

LEARNERS = (0, 1, 2)
WITNESS = 7
VLAN_BASE = 200
# 12,600 new addresses for 10,248 places. The learn queue drops some of the first
# 12,000, so the last 600 come slowly enough that each reaches the table.
PER_LEARNER = 4000
SPACING = 30
TAIL = 200
TAIL_SPACING = 150
PROBES_FIRST = 5
PROBES_LAST = 10


def address(learner, index):
    return packets.mac(0x10_0000 + learner * 0x1_0000 + index)


def sink(learner):
    return learner + 4


def build(seed):
    speeds = {port: SPEED_10G for port in range(4, 8)}
    stimulus, rng = new_case("learning_table_full", 8, seed, speeds)
    per_port = {port: {"learn": 1 if port in LEARNERS else 0} for port in range(8)}
    for learner in LEARNERS:
        per_port[learner]["vid"] = VLAN_BASE + learner
        per_port[sink(learner)]["vid"] = VLAN_BASE + learner
    configure(stimulus, per_port=per_port)
    # Alone in its VLAN, a learner's frames go nowhere but still teach
    for learner in LEARNERS:
        stimulus.vlan_write(VLAN_BASE + learner, 1 << learner, 0)
    stimulus.go()

    unknown = packets.mac(0x5_5555)
    tag = 0
    end = 0
    for learner in LEARNERS:
        for index in range(PER_LEARNER + TAIL):
            cycle = 100 + min(index, PER_LEARNER) * SPACING + learner * 7
            cycle += max(index - PER_LEARNER, 0) * TAIL_SPACING
            data = packets.test_frame(unknown, address(learner, index), 64, tag)
            stimulus.frame(learner, cycle, data, lane=rng.choice((0, 8)))
            # Lookup and learn queues may drop a request, which the counters then hold
            stimulus.frames[-1]["learn_lossy"] = True
            tag += 1
            end = max(end, cycle)

    # Once the learning has settled, the drop counters hold every lost request
    first = True
    for counter in (reg.SA_DROPS, reg.LEARN_DROPS, reg.EVENT_DROPS):
        stimulus.read(counter, cycle=end + 3000 if first else 0, check=False)
        first = False

    # Probes from the sink see a unicast hit on the learner or a flood that also
    # reaches the witness port
    for learner in LEARNERS:
        members = (1 << learner) | (1 << sink(learner)) | (1 << WITNESS)
        stimulus.vlan_write(VLAN_BASE + learner, members, members)
    stimulus.go()
    cycle = 200
    for learner in LEARNERS:
        last = PER_LEARNER + TAIL
        chosen = list(range(PROBES_FIRST)) + list(range(last - PROBES_LAST, last))
        for index in chosen:
            data = packets.test_frame(address(learner, index), packets.mac(0x6_0000 + tag), 64,
                                      tag)
            stimulus.frame(sink(learner), cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            cycle += 200
    stimulus.notes["learn_fill"] = {"requests": len(LEARNERS) * (PER_LEARNER + TAIL)}
    return stimulus
