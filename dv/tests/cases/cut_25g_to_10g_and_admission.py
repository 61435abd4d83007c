"""25G cut-through to slower egresses, then an ingress buffer too full to admit a frame."""

from common import COUNTERS, SPEED_10G, configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg

MTU = 9000
# 9,000 bytes reserve 36 pages and 2,700 bytes take 11, with or without a header word
FILLER = 2700
FILLERS = 3
CUT_SIZES = (6000, 9000, 7500, 9000)
SMALL_SIZES = (64, 65, 200, 1518)
CUT_INGRESS = 0
FULL_INGRESS = 1
BLOCK_INGRESS = 2
CUT_EGRESS = 4
SMALL_EGRESS = 5
BUSY_EGRESS = 6
IDLE_EGRESS = 7


def cut_through(stimulus, rng, tag):
    """Long frames leave before their end arrives; short ones only need exact bytes."""
    # A long frame holds up to 36 pages until its slow egress drains it, so the next
    # round starts only then, to keep every frame of this part admitted
    cycle = 20
    for size in CUT_SIZES:
        for index, size_small in enumerate(SMALL_SIZES):
            vid = (None, 1)[index % 2]
            data = packets.test_frame(station(SMALL_EGRESS), source(CUT_INGRESS), size_small, tag,
                                      vid=vid)
            stimulus.frame(CUT_INGRESS, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            cycle += frame_cycles(size_small, 1) + 20
        data = packets.test_frame(station(CUT_EGRESS), source(CUT_INGRESS), size, tag)
        stimulus.frame(CUT_INGRESS, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(size, SPEED_10G) + 200
    return tag, cycle


def admission(stimulus, rng, tag, start):
    """Fill the buffer of the full ingress behind a busy egress until admission fails."""
    # The 10G blocker holds the busy egress until its end at about start + 2,330, so no
    # page of the full ingress can be read or freed before every refused SOF below
    data = packets.test_frame(station(BUSY_EGRESS), source(BLOCK_INGRESS), MTU, tag)
    stimulus.frame(BLOCK_INGRESS, start, data, lane=0)
    tag += 1

    # 0, 11 and 22 pages in use at each SOF, plus 36 reserved, fit in 64 pages
    cycle = start + 100
    for index in range(FILLERS):
        data = packets.test_frame(station(BUSY_EGRESS), source(FULL_INGRESS), FILLER, tag)
        stimulus.frame(FULL_INGRESS, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(FILLER, 1) + 60

    # 33 pages in use plus 36 reserved do not, for any size or egress
    for egress in (BUSY_EGRESS, IDLE_EGRESS):
        data = packets.test_frame(station(egress), source(FULL_INGRESS), 64, tag)
        stimulus.frame(FULL_INGRESS, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += 60
    assert cycle < start + frame_cycles(MTU, SPEED_10G) - 200

    # Admission again once the busy egress has drained the buffer
    cycle = start + 8000
    for egress, size in ((BUSY_EGRESS, 64), (IDLE_EGRESS, 1518), (BUSY_EGRESS, FILLER)):
        data = packets.test_frame(station(egress), source(FULL_INGRESS), size, tag)
        stimulus.frame(FULL_INGRESS, cycle, data, lane=rng.choice((0, 8)))
        tag += 1
        cycle += frame_cycles(size, 1) + 60
    return tag, cycle


def build(seed):
    speeds = {port: SPEED_10G for port in (BLOCK_INGRESS, CUT_EGRESS, SMALL_EGRESS, BUSY_EGRESS,
                                           IDLE_EGRESS)}
    stimulus, rng = new_case("cut_25g_to_10g_and_admission", 8, seed, speeds)
    configure(stimulus, mtu=MTU)
    for port in (CUT_EGRESS, SMALL_EGRESS, BUSY_EGRESS, IDLE_EGRESS):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag, cut_end = cut_through(stimulus, rng, 0)
    tag, admission_end = admission(stimulus, rng, tag, 100)

    end = max(cut_end, admission_end) + 3000
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=end)
    expected = ((CUT_INGRESS, "drop_admission", 0), (FULL_INGRESS, "drop_admission", 2),
                (BLOCK_INGRESS, "drop_admission", 0),
                (CUT_EGRESS, "tx_cut", len(CUT_SIZES)), (CUT_EGRESS, "tx_stored", 0))
    for port, name, value in expected:
        stimulus.poll(reg.counter_reg(port, name), 0xFFFFFFFF, value, limit=1)
    return stimulus
