"""Every argument register written while each kind of table command is busy.

A register that the command does not write back keeps the value written while it ran, and one
that it writes back reads as the command's result once TBL_STATUS shows done. Where the
interface leaves the write-back open, the case accepts the written value or the result (the
key and VID of a lookup or a VLAN read, the index after a read by index) or does not judge
the register (those a lookup that ends TBL_NOT_FOUND would write back, the index after a
delete, and an entry read from an empty place).
"""

from common import configure, new_case
from model import registers as reg
from model.switch import TABLE_PLACES

ARGUMENTS = (reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI, reg.TBL_MAP_LO, reg.TBL_MAP_HI,
             reg.TBL_UNTAG_LO, reg.TBL_UNTAG_HI, reg.TBL_PORT, reg.TBL_INDEX)
# Value written while the command is busy, unlike any argument or result below. The index is
# past both tables, so it can never be an index that a command found.
RACE_VALUE = {reg.TBL_VID: 0x777, reg.TBL_KEY_LO: 0xA5A5A5A5, reg.TBL_KEY_HI: 0x0B0D,
              reg.TBL_MAP_LO: 0x5A5A0011, reg.TBL_MAP_HI: 1, reg.TBL_UNTAG_LO: 0x3C3C0007,
              reg.TBL_UNTAG_HI: 1, reg.TBL_PORT: 0x2A, reg.TBL_INDEX: 0x3FFF}
NAMES = {reg.TBL_VID: "TBL_VID", reg.TBL_KEY_LO: "TBL_KEY_LO", reg.TBL_KEY_HI: "TBL_KEY_HI",
         reg.TBL_MAP_LO: "TBL_MAP_LO", reg.TBL_MAP_HI: "TBL_MAP_HI",
         reg.TBL_UNTAG_LO: "TBL_UNTAG_LO", reg.TBL_UNTAG_HI: "TBL_UNTAG_HI",
         reg.TBL_PORT: "TBL_PORT", reg.TBL_INDEX: "TBL_INDEX"}

UC_KEY = 0x02_00_00_00_71_01
UC_PORT = 2
MC_GROUP = 0xE0010203
MC_MAP = 0b10110
VLAN = 20
VLAN_MEMBERS = 0b11101
VLAN_UNTAG = 0b00101
# Index of the last stash place, which holds nothing while the table is nearly empty
EMPTY_INDEX = TABLE_PLACES[reg.TBL_UC] - 1

# (name, operation, table, static bit, arguments, needs the index of a lookup just before).
# Keys that an insert adds are new each time, so every insert but the second ends TBL_OK.
KINDS = (
    ("uc-insert", reg.TBL_OP_INSERT, reg.TBL_UC, 1, "new-uc", False),
    ("uc-insert-exists", reg.TBL_OP_INSERT, reg.TBL_UC, 1, "uc", False),
    ("uc-lookup", reg.TBL_OP_LOOKUP, reg.TBL_UC, 1, "uc", False),
    ("uc-lookup-miss", reg.TBL_OP_LOOKUP, reg.TBL_UC, 1, "absent-uc", False),
    ("uc-read-index", reg.TBL_OP_READ_INDEX, reg.TBL_UC, 1, "uc", True),
    ("uc-read-empty", reg.TBL_OP_READ_INDEX, reg.TBL_UC, 1, "empty", False),
    ("uc-read-past", reg.TBL_OP_READ_INDEX, reg.TBL_UC, 1, "past", False),
    ("uc-delete", reg.TBL_OP_DELETE, reg.TBL_UC, 1, "new-uc-present", False),
    ("uc-delete-miss", reg.TBL_OP_DELETE, reg.TBL_UC, 1, "absent-uc", False),
    ("uc-flush", reg.TBL_OP_FLUSH_DYNAMIC, reg.TBL_UC, 1, "uc", False),
    ("mc-insert", reg.TBL_OP_INSERT, reg.TBL_MC, 1, "new-mc", False),
    ("mc-lookup", reg.TBL_OP_LOOKUP, reg.TBL_MC, 1, "mc", False),
    ("mc-read-index", reg.TBL_OP_READ_INDEX, reg.TBL_MC, 1, "mc", True),
    ("mc-delete", reg.TBL_OP_DELETE, reg.TBL_MC, 1, "new-mc-present", False),
    ("vlan-write", reg.TBL_OP_VLAN_WRITE, reg.TBL_VLAN, 1, "vlan", False),
    ("vlan-read", reg.TBL_OP_VLAN_READ, reg.TBL_VLAN, 1, "vlan", False),
    ("nop", 0, reg.TBL_UC, 1, "uc", False),
    ("bad-arg", reg.TBL_OP_INSERT, reg.TBL_UC, 1, "group-uc", False),
)
# Kinds that end before the next access, so no write can meet them busy
INSTANT = ("uc-read-empty", "uc-read-past", "nop", "bad-arg")
# Registers that each kind writes back with a value the model cannot give (entry index, or the
# entry read by index), judged by check() below
ENTRY_FIELDS = {reg.TBL_UC: (reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI, reg.TBL_PORT),
                reg.TBL_MC: (reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_MAP_LO, reg.TBL_MAP_HI)}


def command_word(op, table, static):
    return op | (table << 4) | (static << 8)


def write_arguments(stimulus, values):
    for address in ARGUMENTS:
        if address in values:
            stimulus.write(address, values[address])


def base_values(kind, serial):
    """Arguments of one command; the registers it does not use hold values of their own."""
    values = {reg.TBL_VID: 1, reg.TBL_KEY_LO: 0x11111111, reg.TBL_KEY_HI: 0x0200,
              reg.TBL_MAP_LO: 0x3, reg.TBL_MAP_HI: 0, reg.TBL_UNTAG_LO: 0x1,
              reg.TBL_UNTAG_HI: 0, reg.TBL_PORT: 1, reg.TBL_INDEX: 0x123}
    if kind in ("uc", "new-uc", "new-uc-present", "absent-uc", "group-uc"):
        key = {"uc": UC_KEY, "absent-uc": UC_KEY + 0x100000, "group-uc": UC_KEY | (1 << 40),
               "new-uc": UC_KEY + 0x1000 + serial, "new-uc-present": UC_KEY + 0x1000 + serial}[kind]
        values.update({reg.TBL_KEY_LO: key & 0xFFFFFFFF, reg.TBL_KEY_HI: key >> 32,
                       reg.TBL_PORT: UC_PORT if kind == "uc" else 3})
    elif kind in ("mc", "new-mc", "new-mc-present"):
        group = MC_GROUP if kind == "mc" else MC_GROUP + 0x100 + serial
        values.update({reg.TBL_KEY_LO: group, reg.TBL_KEY_HI: 0,
                       reg.TBL_MAP_LO: MC_MAP if kind == "mc" else 0b00110})
    elif kind == "vlan":
        values.update({reg.TBL_VID: VLAN, reg.TBL_MAP_LO: VLAN_MEMBERS,
                       reg.TBL_UNTAG_LO: VLAN_UNTAG})
    elif kind == "empty":
        values[reg.TBL_INDEX] = EMPTY_INDEX
    elif kind == "past":
        values[reg.TBL_INDEX] = 0x3FFE
    return values


def build(seed):
    stimulus, _ = new_case("table_writeback_busy", 4, seed)
    configure(stimulus)
    notes = stimulus.notes
    notes.update(trials=[], table_status_own=[], polls=0)

    def poll():
        stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
        notes["polls"] += 1

    def command(op, table, static, own_status=False):
        stimulus.write(reg.TBL_CMD, command_word(op, table, static))
        if own_status:
            notes["table_status_own"].append(notes["polls"])
        poll()

    # Entries that the lookups and reads find
    stimulus.vlan_write(VLAN, VLAN_MEMBERS, VLAN_UNTAG)
    notes["polls"] += 1
    write_arguments(stimulus, base_values("uc", 0))
    command(reg.TBL_OP_INSERT, reg.TBL_UC, 1)
    write_arguments(stimulus, base_values("mc", 0))
    command(reg.TBL_OP_INSERT, reg.TBL_MC, 1)
    stimulus.go()

    # The input as it was found: an insert with the low key and port rewritten while it runs,
    # then a second insert, which must add the new key with the new port
    first = 0x02_00_00_00_7A_00
    second = first + 1
    stimulus.write(reg.TBL_VID, 1)
    stimulus.write(reg.TBL_KEY_HI, first >> 32)
    stimulus.write(reg.TBL_PORT, 2)
    stimulus.write(reg.TBL_KEY_LO, first & 0xFFFFFFFF)
    stimulus.write(reg.TBL_CMD, command_word(reg.TBL_OP_INSERT, reg.TBL_UC, 1))
    stimulus.write(reg.TBL_KEY_LO, second & 0xFFFFFFFF)
    stimulus.write(reg.TBL_PORT, 3)
    stimulus.read(reg.TBL_STATUS, check=False)
    poll()
    stimulus.read(reg.TBL_KEY_LO)
    stimulus.read(reg.TBL_PORT)
    command(reg.TBL_OP_INSERT, reg.TBL_UC, 1)
    command(reg.TBL_OP_LOOKUP, reg.TBL_UC, 1)
    stimulus.read(reg.TBL_PORT)
    notes["first_reads"] = 4

    # Every register written while every kind of command runs
    serial = 0
    for name, op, table, static, kind, after_lookup in KINDS:
        for address in ARGUMENTS:
            serial += 1
            values = base_values(kind, serial)
            if kind in ("new-uc-present", "new-mc-present"):
                write_arguments(stimulus, values)
                command(reg.TBL_OP_INSERT, table, 1)
            if after_lookup:
                # The index comes from a lookup of the same entry
                values.pop(reg.TBL_INDEX)
                write_arguments(stimulus, values)
                command(reg.TBL_OP_LOOKUP, table, 1)
            else:
                write_arguments(stimulus, values)
            stimulus.write(reg.TBL_CMD, command_word(op, table, static))
            stimulus.write(address, RACE_VALUE[address])
            stimulus.read(reg.TBL_STATUS, check=False)
            if kind == "empty" or after_lookup:
                # The model does not place entries, so the read's status is judged below
                notes["table_status_own"].append(notes["polls"])
            trial_poll = notes["polls"]
            poll()
            for read in ARGUMENTS:
                stimulus.read(read)
            notes["trials"].append({"name": name, "op": op, "table": table, "address": address,
                                    "values": values, "after_lookup": after_lookup,
                                    "poll": trial_poll})
            if name == "uc-flush":
                # The flush removes nothing static, but the entry goes back for later kinds
                write_arguments(stimulus, base_values("uc", 0))
                command(reg.TBL_OP_INSERT, reg.TBL_UC, 1)
    stimulus.drain = 200
    notes["max_cycles"] = 400_000
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """The reads of each trial: TBL_STATUS right after the racing write, then the nine argument
    registers once done. The generic register checks compare every register the model can
    tell; this judges the index and the entry read by index, and counts the races run."""
    notes = scenario["notes"]
    reads = [(address, data) for _, _, address, data, _ in log.reads]
    polls = [data for _, _, address, data, _, _ in log.polls if address == reg.TBL_STATUS]
    position = notes["first_reads"]
    raced = {}
    tally.check("reads", len(reads) == position + 10 * len(notes["trials"]),
                f"{len(reads)} reads in the log, {position + 10 * len(notes['trials'])} planned")
    status = reads[0][1] if reads else 0
    tally.check("exercised", bool(status & 1), f"TBL_STATUS {status:03x} after the writes that "
                "met the first insert, so they did not meet it")
    found_index = None
    for trial in notes["trials"]:
        group = reads[position:position + 10]
        position += 10
        if len(group) < 10:
            return
        status = group[0][1]
        values = dict(zip(ARGUMENTS, (data for _, data in group[1:])))
        address = trial["address"]
        name = NAMES[address]
        busy = bool(status & 1)
        raced.setdefault(trial["name"], []).append(busy)
        table = trial["table"]
        places = TABLE_PLACES.get(table, 0)
        if trial["op"] in (reg.TBL_OP_INSERT, reg.TBL_OP_LOOKUP) and trial["name"] not in (
                "uc-lookup-miss", "bad-arg"):
            # A command that found or made its entry writes back that entry's index
            index = values[reg.TBL_INDEX]
            tally.check("index", index < places, f"{trial['name']} with {name} written while "
                        f"busy: TBL_INDEX reads {index:#x}, not an index of the table")
            if trial["name"] in ("uc-lookup", "mc-lookup"):
                found_index = index
        if (trial["name"] in ("uc-lookup", "mc-lookup", "vlan-read")
                and address in (reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI)):
            # The key and VID may be written back as the command took them, or keep the write
            taken = {int(field): value for field, value in trial["values"].items()}[address]
            tally.check("either", values[address] in (RACE_VALUE[address], taken),
                        f"{trial['name']} with {name} written while busy: reads "
                        f"{values[address]:#x}, written {RACE_VALUE[address]:#x}, taken "
                        f"{taken:#x}")
        if trial["after_lookup"]:
            # The read by index returns the entry that the lookup before it found
            status = polls[trial["poll"]] if trial["poll"] < len(polls) else 0
            tally.check("read-index", (status >> 2) & 7 == reg.TBL_OK, f"{trial['name']} "
                        f"with {name} written while busy: status {(status >> 2) & 7}")
            wanted = {int(field): value for field, value in trial["values"].items()}
            if table == reg.TBL_MC:
                wanted[reg.TBL_MAP_LO] = MC_MAP
                wanted[reg.TBL_MAP_HI] = 0
            for field in ENTRY_FIELDS[table]:
                tally.check("read-index", values[field] == wanted[field],
                            f"{trial['name']} with {name} written while busy: "
                            f"{NAMES[field]} reads {values[field]:#x}, the entry holds "
                            f"{wanted[field]:#x}")
            tally.check("read-index", values[reg.TBL_INDEX] in (RACE_VALUE[reg.TBL_INDEX],
                                                                found_index)
                        if address == reg.TBL_INDEX else values[reg.TBL_INDEX] == found_index,
                        f"{trial['name']} with {name} written while busy: TBL_INDEX reads "
                        f"{values[reg.TBL_INDEX]:#x}, the entry is at {found_index}")
    for kind, outcomes in raced.items():
        print(f"{kind}: {sum(outcomes)} of {len(outcomes)} argument writes met the busy command")
    idle = [kind for kind, outcomes in raced.items() if not any(outcomes) and kind not in INSTANT]
    tally.check("exercised", not idle, f"kinds whose command was never busy at the next "
                f"access: {idle}")
