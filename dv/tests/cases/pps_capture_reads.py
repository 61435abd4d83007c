"""Reads of the 1PPS capture registers with edges falling between the reads of one capture,
across a seconds boundary."""

from common import configure, new_case
from model import registers as reg

STEP = 2
EDGES = 60
EDGE_GAP = 29
HIGH = 9
START = 400
# The step lands 40 edges' worth of cycles before the second ends, so the later captures fall
# in the next second
STEP_NS = 1_000_000_000 - 40 * EDGE_GAP * 3
READS = (reg.TB_PPS_SEC_LO, reg.TB_PPS_NS, reg.TB_PPS_FRAC)


def build(seed, ports=8):
    stimulus, rng = new_case("pps_capture_reads", 8, seed)
    configure(stimulus)
    stimulus.go()
    stimulus.write(reg.TB_SEC_LO, 7, cycle=100)
    stimulus.write(reg.TB_SEC_HI, 0)
    stimulus.write(reg.TB_NS, STEP_NS)
    stimulus.write(reg.TB_CTRL, STEP)
    for edge in range(EDGES):
        at = START + edge * EDGE_GAP + rng.randrange(3)
        stimulus.pps(1, cycle=at)
        stimulus.pps(0, cycle=at + HIGH)
    for group in range(EDGES * EDGE_GAP // 12):
        for address in READS:
            stimulus.read(address, cycle=START + 10 if group == 0 and address == READS[0] else 0)
    stimulus.drain = 200
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each read is checked against the model's capture of its own cycle by the register checks.
    Here the case counts the groups of reads that an edge split, so that it is known to have met
    the race."""
    reads = [(issue, address, data) for issue, _, address, data, _ in log.reads
             if address in READS]
    edges = [cycle for cycle, level in log.pps_in if level]
    groups = [reads[index:index + 3] for index in range(0, len(reads) - 2, 3)]
    split = 0
    for group in groups:
        if [address for _, address, _ in group] != list(READS):
            tally.check("reads", False, f"reads out of order from cycle {group[0][0]}")
            return
        first, last = group[0][0], group[-1][0]
        split += any(first < edge + 4 <= last for edge in edges)
    seconds = sorted({data for _, address, data in reads if address == reg.TB_PPS_SEC_LO})
    print(f"capture read groups: {len(groups)}, split by an edge {split}, capture seconds read "
          f"{seconds}")
    tally.check("exercised", split > 0, "no edge fell between the reads of one capture")
