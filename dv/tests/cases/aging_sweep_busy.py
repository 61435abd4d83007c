"""Aging ticks that fall due while a long table command runs delay the sweep, and skip no slot.

AGING_PERIOD 1 gives a tick every 16 cycles. With 400 dynamic entries in the unicast table,
TBL_OP_FLUSH_DYNAMIC is written 1,600 cycles after the period, when the sweep has reached
slot 100, and runs long enough for hundreds of ticks to fall due. Only 15 of them are kept,
so after the flush the sweep goes on from about slot 115. New dynamic entries are inserted
right after the flush, starting with their hit bit set, and looked up some 9,000 cycles
later: an entry whose slot the sweep visited in between has its hit bit clear, any other
has it set. The visit cycles come from the model's sweep, with a margin of three ticks for
the tick phase, the flush's completion and the engine's commands, and entries whose
visit falls within the margin of their insert or lookup are not judged.
"""

from common import configure, new_case
from model import packets
from model import registers as reg
from model.learning import AGING_TICK, aging_visits, sweep_slot

VID = 1
FILLED = 400
FILLED_PORT = 3
PROBES = 160
PROBE_PORT = 2
FLUSH_AFTER = 1600
# Cycles from the flush's completion to the first lookup of a probe
LOOKUP_AFTER = 9000
MARGIN = 3 * AGING_TICK


def key(index, base):
    return packets.mac_bytes(packets.mac(base + index))


def set_key(stimulus, mac, cycle=0):
    value = int.from_bytes(mac, "big")
    stimulus.write(reg.TBL_VID, VID, cycle=cycle)
    stimulus.write(reg.TBL_KEY_LO, value & 0xFFFFFFFF)
    stimulus.write(reg.TBL_KEY_HI, value >> 32)


def dynamic_insert(stimulus, mac, port):
    set_key(stimulus, mac)
    stimulus.write(reg.TBL_PORT, port)
    stimulus.table_command(reg.TBL_OP_INSERT, reg.TBL_UC, static=0)


def build(seed):
    stimulus, _ = new_case("aging_sweep_busy", 4, seed)
    configure(stimulus)
    for index in range(FILLED):
        dynamic_insert(stimulus, key(index, 0x30000), FILLED_PORT)
    stimulus.go()

    # The period, then the flush once the sweep has reached slot 100
    stimulus.write(reg.AGING_PERIOD, 1)
    stimulus.write(reg.TBL_CMD, reg.TBL_OP_FLUSH_DYNAMIC | (reg.TBL_UC << 4), cycle=FLUSH_AFTER)
    stimulus.poll(reg.TBL_STATUS, 0x3, 0x2, limit=100_000)
    stimulus.go()

    # New dynamic entries right after the flush, each with the index it took
    for index in range(PROBES):
        dynamic_insert(stimulus, key(index, 0x40000), PROBE_PORT)
        stimulus.read(reg.TBL_INDEX, check=False)

    # Their hit bits, read by lookups
    for index in range(PROBES):
        set_key(stimulus, key(index, 0x40000), cycle=LOOKUP_AFTER if index == 0 else 0)
        stimulus.table_command(reg.TBL_OP_LOOKUP, reg.TBL_UC)
    stimulus.drain = 200
    stimulus.notes["max_cycles"] = 200_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Hit bit of each probe at its lookup against the model's sweep."""
    writes = log.writes
    period = [done for _, done, address, data, _ in writes
              if address == reg.AGING_PERIOD and data == 1]
    commands = [(done, data) for _, done, address, data, _ in writes if address == reg.TBL_CMD]
    flush = [done for done, data in commands if data & 0xF == reg.TBL_OP_FLUSH_DYNAMIC]
    if not period or not flush:
        tally.check("sweep", False, "no AGING_PERIOD or flush write in the log")
        return

    # Engine busy from each command's write to the first read of TBL_STATUS that showed it done
    busy = []
    for done, _ in commands:
        shown = [cycle for cycle, busy_bit in expected.status_seen
                 if cycle > done and not busy_bit]
        busy.append((done, shown[0] if shown else done + 4))
    flush_end = [end for start, end in busy if start == flush[0]][0]
    visits = aging_visits(period[0], 1, busy, log.end or flush_end + 40_000)
    by_slot = {}
    for cycle, slot in visits:
        by_slot.setdefault(slot, []).append(cycle)
    reached = [slot for cycle, slot in visits if cycle <= flush_end + AGING_TICK]
    print(f"flush written at {flush[0]}, done by {flush_end}; the model's sweep is at slot "
          f"{reached[-1] if reached else None} then")

    # Inserts of probes after the flush, with the index read after each, and their lookups
    index_reads = [data for _, _, address, data, _ in log.reads if address == reg.TBL_INDEX]
    inserts = [done for done, data in commands
               if done > flush[0] and data & 0xF == reg.TBL_OP_INSERT]
    lookups = [done for done, data in commands if data & 0xF == reg.TBL_OP_LOOKUP]
    statuses = [data for _, _, address, data, _, _ in log.polls if address == reg.TBL_STATUS]
    lookup_status = statuses[-PROBES:]
    complete = len(inserts) == len(lookups) == len(index_reads) == PROBES
    tally.check("sweep", complete, f"{len(inserts)} inserts, {len(index_reads)} index reads and "
                f"{len(lookups)} lookups of {PROBES} probes")
    if not complete:
        return
    judged = cleared = 0
    for probe in range(PROBES):
        slot = sweep_slot(index_reads[probe])
        inserted, looked = inserts[probe], lookups[probe]
        status = lookup_status[probe]
        hit = (status >> 9) & 1
        times = by_slot.get(slot, [])
        sure = any(inserted + MARGIN < cycle < looked - MARGIN for cycle in times)
        maybe = any(inserted - MARGIN <= cycle <= looked + MARGIN for cycle in times)
        tally.check("lookup", (status >> 2) & 7 == reg.TBL_OK and status & (1 << 8),
                    f"probe {probe}: lookup status {status:03x}")
        if sure == maybe:
            judged += 1
            cleared += sure
            between = [cycle for cycle in times if inserted < cycle < looked]
            tally.check("hit", hit == (0 if sure else 1),
                        f"probe {probe} at index {index_reads[probe]} (slot {slot}), inserted "
                        f"at {inserted} and looked up at {looked}: hit bit {hit}, but the "
                        + (f"sweep visits slot {slot} at {between}"
                           if sure else f"sweep does not visit slot {slot} in between")
                        + f" (slot {reached[-1] if reached else None} at the flush's end)")
    print(f"probes judged {judged} of {PROBES}, {cleared} of them visited between insert and "
          "lookup")
    tally.check("exercised", cleared >= 10, f"only {cleared} probes were visited between their "
                "insert and lookup")
