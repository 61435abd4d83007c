"""Every table operation against every table code, with its status and argument registers.

Each of the 16 operation codes is sent to each of the four table codes in random order. A
command whose operation does not fit its table, operations 8 to 15 and every operation but 0
on table code 3 must end TBL_BAD_ARG and change nothing, so every argument register still
reads what was written before it. Operation 0 ends TBL_OK on every table code and changes
nothing either. Each of them carries arguments that would show in a later control command or
in the closing traffic if the command had acted on some table. The operations on the tables
they fit run as controls between them. Right after each TBL_CMD a
read of TBL_STATUS must show busy or done with the new status, never the status of the
command before, which always differs from it.
"""

from common import configure, new_case, source, station
from model import packets
from model import registers as reg

TABLE_CODES = 4
OPERATIONS = 16
VID = 1
OTHER_VID = 5
OTHER_MEMBERS = 0b10110
OTHER_UNTAG = 0b00100
GROUP = 0xE0010203
GROUP_MAP = 0b0110
# Keys that no command may add: a station on port 3 and a group
ABSENT_PORT = 3
ABSENT_GROUP = 0xE0090909
# Static and dynamic unicast entries that every probe must leave in place
STATIC_PORT = 1
DYNAMIC_PORT = 2
# Control insert and delete of a unicast key and a multicast group of their own
CONTROL_PORT = 0
CONTROL_GROUP = 0xE0050505
STATUS_DONE = 0x2
ARGUMENTS = (reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI, reg.TBL_MAP_LO, reg.TBL_MAP_HI,
             reg.TBL_UNTAG_LO, reg.TBL_UNTAG_HI, reg.TBL_PORT, reg.TBL_INDEX)
NAMES = {1: "INSERT", 2: "DELETE", 3: "LOOKUP", 4: "READ_INDEX", 5: "VLAN_WRITE",
         6: "VLAN_READ", 7: "FLUSH_DYNAMIC"}
TABLE_NAMES = {reg.TBL_UC: "unicast", reg.TBL_MC: "multicast", reg.TBL_VLAN: "VLAN", 3: "code 3"}
FRAME_LENGTH = 96
TRAFFIC_SETTLE = 600
# Operations that fit a table: four on each of two tables, two VLAN operations and the flush
FITTING = 12


def fits(op, table):
    """True when the interface gives the operation a meaning on the table."""
    if op in (reg.TBL_OP_INSERT, reg.TBL_OP_DELETE, reg.TBL_OP_LOOKUP, reg.TBL_OP_READ_INDEX):
        return table in (reg.TBL_UC, reg.TBL_MC)
    if op in (reg.TBL_OP_VLAN_WRITE, reg.TBL_OP_VLAN_READ):
        return table == reg.TBL_VLAN
    if op == reg.TBL_OP_FLUSH_DYNAMIC:
        return table in (reg.TBL_UC, reg.TBL_MC)
    return False


def refused_status(op, table):
    """Status of a command that is not a control, from the table command rules."""
    return reg.TBL_OK if op == 0 else reg.TBL_BAD_ARG


def mac_value(text):
    return int.from_bytes(packets.mac_bytes(text), "big")


class Sequence:
    """Writes commands and remembers what the case expects of each read and poll."""

    def __init__(self, stimulus, rng):
        self.stimulus = stimulus
        self.rng = rng
        self.reads = []
        self.polls = []
        self.written = {}

    def count(self, kind):
        return sum(1 for command in self.stimulus.commands if command[0] == kind)

    def arguments(self, values, cycle=0):
        """Write every argument register, those not given with random values."""
        self.written = {}
        for address in ARGUMENTS:
            value = values.get(address)
            if value is None:
                value = self.rng.getrandbits(32) & reg.STAGING_MASK[address]
            self.written[address] = value
            self.stimulus.write(address, value, cycle=cycle)
            cycle = 0

    def command(self, label, op, table, status, kept=ARGUMENTS, entry=None, static=None):
        """One command, a read of TBL_STATUS right after it, its poll and a read of every
        argument register. kept names the registers that must still read as written; entry
        gives registers the command must write back, with their values."""
        static = self.rng.randrange(2) if static is None else static
        self.stimulus.write(reg.TBL_CMD, op | (table << 4) | (static << 8))
        self.reads.append(("status-now", label, reg.TBL_STATUS, status))
        self.stimulus.read(reg.TBL_STATUS, check=False)
        self.polls.append((label, status, op, table))
        self.stimulus.poll(reg.TBL_STATUS, 0x3, STATUS_DONE)
        for address in ARGUMENTS:
            wanted = None
            if address in kept:
                wanted = self.written[address]
            if entry and address in entry:
                wanted = entry[address]
            self.reads.append(("argument", label, address, wanted))
            self.stimulus.read(address)


def build(seed, ports=4):
    stimulus, rng = new_case("tbl_cmd_wrong_table", ports, seed)
    configure(stimulus)
    static_mac = mac_value(station(STATIC_PORT))
    dynamic_mac = mac_value(station(DYNAMIC_PORT))
    absent_mac = mac_value(station(ABSENT_PORT))
    control_mac = mac_value(station(CONTROL_PORT))
    stimulus.uc_insert(VID, packets.mac_bytes(station(STATIC_PORT)), STATIC_PORT)
    stimulus.write(reg.TBL_VID, VID)
    stimulus.write(reg.TBL_KEY_LO, dynamic_mac & 0xFFFFFFFF)
    stimulus.write(reg.TBL_KEY_HI, dynamic_mac >> 32)
    stimulus.write(reg.TBL_PORT, DYNAMIC_PORT)
    stimulus.table_command(reg.TBL_OP_INSERT, reg.TBL_UC, static=0)
    stimulus.mc_insert(VID, GROUP, GROUP_MAP)
    stimulus.vlan_write(OTHER_VID, OTHER_MEMBERS, OTHER_UNTAG)
    stimulus.go()
    sequence = Sequence(stimulus, rng)

    def mac_arguments(value, port=None):
        return {reg.TBL_VID: VID, reg.TBL_KEY_LO: value & 0xFFFFFFFF, reg.TBL_KEY_HI: value >> 32,
                reg.TBL_PORT: port}

    def probe_arguments(op):
        """Arguments that make a wrongly applied command visible later."""
        choice = rng.randrange(2)
        if op == reg.TBL_OP_INSERT:
            # A new key or group that later lookups must still miss
            if choice:
                return mac_arguments(absent_mac, ABSENT_PORT)
            return {reg.TBL_VID: VID, reg.TBL_KEY_LO: ABSENT_GROUP, reg.TBL_KEY_HI: 0,
                    reg.TBL_MAP_LO: 0b1001, reg.TBL_MAP_HI: 0}
        if op == reg.TBL_OP_VLAN_WRITE:
            # No members, which would drop the closing traffic or change VLAN 5's maps
            return {reg.TBL_VID: (VID, OTHER_VID)[choice], reg.TBL_MAP_LO: 0, reg.TBL_MAP_HI: 0,
                    reg.TBL_UNTAG_LO: 0, reg.TBL_UNTAG_HI: 0}
        if op == reg.TBL_OP_VLAN_READ:
            return {reg.TBL_VID: (VID, OTHER_VID)[choice]}
        if op == reg.TBL_OP_READ_INDEX:
            return {reg.TBL_INDEX: rng.randrange(16)}
        # Present keys, which a delete, lookup or flush acting anywhere would change or find
        if choice:
            return mac_arguments((static_mac, dynamic_mac)[rng.randrange(2)])
        return {reg.TBL_VID: VID, reg.TBL_KEY_LO: GROUP, reg.TBL_KEY_HI: 0}

    def lead(status, cycle=0):
        """A lookup whose status differs from the next command's, so that a stale status shows."""
        if status == reg.TBL_OK:
            sequence.arguments(mac_arguments(absent_mac), cycle)
            sequence.command("lead lookup miss", reg.TBL_OP_LOOKUP, reg.TBL_UC, reg.TBL_NOT_FOUND)
        else:
            sequence.arguments(mac_arguments(static_mac), cycle)
            sequence.command("lead lookup hit", reg.TBL_OP_LOOKUP, reg.TBL_UC, reg.TBL_OK,
                             kept=(reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI,
                                   reg.TBL_MAP_LO, reg.TBL_MAP_HI, reg.TBL_UNTAG_LO,
                                   reg.TBL_UNTAG_HI),
                             entry={reg.TBL_PORT: STATIC_PORT})

    # Probes: every operation on every table it does not fit
    probes = [(op, table) for op in range(OPERATIONS) for table in range(TABLE_CODES)
              if not fits(op, table)]
    rng.shuffle(probes)
    for op, table in probes:
        status = refused_status(op, table)
        lead(status)
        sequence.arguments(probe_arguments(op))
        label = f"op {op} ({NAMES.get(op, 'undefined')}) on the {TABLE_NAMES[table]} table"
        sequence.command(label, op, table, status)

    # Controls: each operation on a table it fits, with the entry it writes back
    lead(reg.TBL_OK)
    sequence.arguments(mac_arguments(static_mac))
    sequence.command("control unicast lookup", reg.TBL_OP_LOOKUP, reg.TBL_UC, reg.TBL_OK,
                     kept=(reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI, reg.TBL_MAP_LO,
                           reg.TBL_MAP_HI, reg.TBL_UNTAG_LO, reg.TBL_UNTAG_HI),
                     entry={reg.TBL_PORT: STATIC_PORT})
    # A read by index of the place the lookup found, with the index left as written back
    for address in ARGUMENTS[:-1]:
        value = rng.getrandbits(32) & reg.STAGING_MASK[address]
        sequence.written[address] = value
        stimulus.write(address, value)
    sequence.command("control unicast read by index", reg.TBL_OP_READ_INDEX, reg.TBL_UC,
                     reg.TBL_OK, kept=(reg.TBL_MAP_LO, reg.TBL_MAP_HI, reg.TBL_UNTAG_LO,
                                       reg.TBL_UNTAG_HI),
                     entry={reg.TBL_VID: VID, reg.TBL_KEY_LO: static_mac & 0xFFFFFFFF,
                            reg.TBL_KEY_HI: static_mac >> 32, reg.TBL_PORT: STATIC_PORT})
    lead(reg.TBL_OK)
    sequence.arguments({reg.TBL_VID: VID, reg.TBL_KEY_LO: GROUP, reg.TBL_KEY_HI: 0})
    sequence.command("control multicast lookup", reg.TBL_OP_LOOKUP, reg.TBL_MC, reg.TBL_OK,
                     kept=(reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI, reg.TBL_UNTAG_LO,
                           reg.TBL_UNTAG_HI, reg.TBL_PORT),
                     entry={reg.TBL_MAP_LO: GROUP_MAP, reg.TBL_MAP_HI: 0})
    for address in ARGUMENTS[:-1]:
        value = rng.getrandbits(32) & reg.STAGING_MASK[address]
        sequence.written[address] = value
        stimulus.write(address, value)
    sequence.command("control multicast read by index", reg.TBL_OP_READ_INDEX, reg.TBL_MC,
                     reg.TBL_OK, kept=(reg.TBL_KEY_HI, reg.TBL_UNTAG_LO, reg.TBL_UNTAG_HI,
                                       reg.TBL_PORT),
                     entry={reg.TBL_VID: VID, reg.TBL_KEY_LO: GROUP,
                            reg.TBL_MAP_LO: GROUP_MAP, reg.TBL_MAP_HI: 0})
    lead(reg.TBL_OK)
    sequence.arguments({reg.TBL_VID: OTHER_VID})
    sequence.command("control VLAN read", reg.TBL_OP_VLAN_READ, reg.TBL_VLAN, reg.TBL_OK,
                     kept=(reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI, reg.TBL_PORT,
                           reg.TBL_INDEX),
                     entry={reg.TBL_MAP_LO: OTHER_MEMBERS, reg.TBL_MAP_HI: 0,
                            reg.TBL_UNTAG_LO: OTHER_UNTAG, reg.TBL_UNTAG_HI: 0})
    lead(reg.TBL_OK)
    sequence.arguments({reg.TBL_VID: OTHER_VID, reg.TBL_MAP_LO: OTHER_MEMBERS, reg.TBL_MAP_HI: 0,
                        reg.TBL_UNTAG_LO: OTHER_UNTAG, reg.TBL_UNTAG_HI: 0})
    sequence.command("control VLAN write", reg.TBL_OP_VLAN_WRITE, reg.TBL_VLAN, reg.TBL_OK)

    # Unicast lookups of keys, each with the entry's port or None where it must miss
    def look_up(when, keys):
        for label, value, status, port in keys:
            lead(reg.TBL_NOT_FOUND if status == reg.TBL_OK else reg.TBL_OK)
            sequence.arguments(mac_arguments(value))
            kept = (reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI, reg.TBL_MAP_LO, reg.TBL_MAP_HI,
                    reg.TBL_UNTAG_LO, reg.TBL_UNTAG_HI)
            entry = {reg.TBL_PORT: port} if port is not None else None
            if port is None:
                kept = ARGUMENTS
            sequence.command(f"{when}, lookup of the {label}", reg.TBL_OP_LOOKUP,
                             reg.TBL_UC, status, kept=kept, entry=entry)

    # Keys the probes must not have added or removed
    look_up("after the probes", (("absent key", absent_mac, reg.TBL_NOT_FOUND, None),
                                 ("static key", static_mac, reg.TBL_OK, STATIC_PORT),
                                 ("dynamic key", dynamic_mac, reg.TBL_OK, DYNAMIC_PORT)))
    lead(reg.TBL_OK)
    sequence.arguments({reg.TBL_VID: VID, reg.TBL_KEY_LO: ABSENT_GROUP, reg.TBL_KEY_HI: 0})
    sequence.command("after the probes, lookup of the absent group", reg.TBL_OP_LOOKUP,
                     reg.TBL_MC, reg.TBL_NOT_FOUND)

    # Insert, delete and flush where they fit
    lead(reg.TBL_OK)
    sequence.arguments(mac_arguments(control_mac, CONTROL_PORT))
    sequence.command("control unicast insert", reg.TBL_OP_INSERT, reg.TBL_UC, reg.TBL_OK,
                     kept=ARGUMENTS[:-1], static=1)
    lead(reg.TBL_OK)
    sequence.arguments(mac_arguments(control_mac))
    sequence.command("control unicast delete", reg.TBL_OP_DELETE, reg.TBL_UC, reg.TBL_OK)
    lead(reg.TBL_OK)
    sequence.arguments({reg.TBL_VID: VID, reg.TBL_KEY_LO: CONTROL_GROUP, reg.TBL_KEY_HI: 0,
                        reg.TBL_MAP_LO: 0b0011, reg.TBL_MAP_HI: 0})
    sequence.command("control multicast insert", reg.TBL_OP_INSERT, reg.TBL_MC, reg.TBL_OK,
                     kept=ARGUMENTS[:-1])
    lead(reg.TBL_OK)
    sequence.arguments({reg.TBL_VID: VID, reg.TBL_KEY_LO: CONTROL_GROUP, reg.TBL_KEY_HI: 0})
    sequence.command("control multicast delete", reg.TBL_OP_DELETE, reg.TBL_MC, reg.TBL_OK)
    lead(reg.TBL_OK)
    sequence.arguments({})
    sequence.command("flush on the multicast table", reg.TBL_OP_FLUSH_DYNAMIC, reg.TBL_MC,
                     reg.TBL_OK)
    lead(reg.TBL_NOT_FOUND)
    sequence.arguments(mac_arguments(dynamic_mac))
    sequence.command("dynamic key after the multicast flush", reg.TBL_OP_LOOKUP, reg.TBL_UC,
                     reg.TBL_OK, kept=ARGUMENTS[:7], entry={reg.TBL_PORT: DYNAMIC_PORT})

    # Traffic through the entries and VLAN 1 that the probes must have left alone
    stimulus.go()
    cycle = 100
    tag = 0
    for ingress in range(ports):
        for egress in (STATIC_PORT, DYNAMIC_PORT):
            if egress == ingress:
                continue
            data = packets.test_frame(station(egress), source(ingress), FRAME_LENGTH, tag)
            stimulus.frame(ingress, cycle, data)
            tag += 1
        data = packets.udp_frame(packets.group_mac(GROUP), source(ingress),
                                 packets.ip_text(GROUP), FRAME_LENGTH, tag)
        stimulus.frame(ingress, cycle + 40, data)
        tag += 1
        cycle += 150

    # The dynamic-entry flush on its own table, once the traffic has left
    lead(reg.TBL_OK, cycle + TRAFFIC_SETTLE)
    sequence.arguments({})
    sequence.command("control unicast flush", reg.TBL_OP_FLUSH_DYNAMIC, reg.TBL_UC, reg.TBL_OK)
    look_up("after the unicast flush", (("dynamic key", dynamic_mac, reg.TBL_NOT_FOUND, None),
                                        ("static key", static_mac, reg.TBL_OK, STATIC_PORT)))

    stimulus.notes["case_reads"] = sequence.reads
    stimulus.notes["case_polls"] = sequence.polls
    stimulus.drain = 1500
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Status right after each command, status when done and every argument register, against
    the interface's rules as written into the scenario by the case."""
    notes = scenario["notes"]
    wanted_reads = notes["case_reads"]
    wanted_polls = notes["case_polls"]
    polls = [poll for poll in log.polls if poll[2] == reg.TBL_STATUS][-len(wanted_polls):]
    reads = log.reads[-len(wanted_reads):]
    tally.check("case-log", len(reads) == len(wanted_reads) and len(polls) == len(wanted_polls),
                f"{len(reads)} reads and {len(polls)} status polls in the log, the case made "
                f"{len(wanted_reads)} and {len(wanted_polls)}")
    if len(reads) != len(wanted_reads) or len(polls) != len(wanted_polls):
        return
    busy_now = 0
    probes = 0
    for (kind, label, address, wanted), (issue, _, seen_address, data, response) in zip(
            wanted_reads, reads):
        if seen_address != address:
            tally.check("case-log", False, f"read of {seen_address:04x} where the case read "
                        f"{address:04x}")
            return
        if kind == "status-now":
            busy, done, code = data & 1, (data >> 1) & 1, (data >> 2) & 7
            busy_now += busy
            tally.check("status-now", busy or (done and code == wanted),
                        f"{label}: TBL_STATUS read at cycle {issue} right after TBL_CMD gives "
                        f"{data:03x} (busy {busy}, done {done}, status {code}), expected busy or "
                        f"done with status {wanted}")
        elif wanted is not None:
            tally.check("write-back", response == reg.RESP_OKAY and data == wanted,
                        f"{label}: register {address:04x} read at cycle {issue} gives "
                        f"{data:#x}, expected {wanted:#x}")
    for (label, wanted, op, table), poll in zip(wanted_polls, polls):
        issue, _, _, data, _, matched = poll
        code = (data >> 2) & 7
        tally.check("status", matched == 1 and code == wanted,
                    f"{label}: TBL_STATUS done from cycle {issue} with status {code}, expected "
                    f"{wanted} (data {data:03x})")
        if not fits(op, table) or op == 0:
            probes += 1
        if op == reg.TBL_OP_VLAN_READ and table == reg.TBL_VLAN:
            tally.check("status", (data >> 8) & 1 == 1, f"{label}: entry valid clear in "
                        f"{data:03x} for a VLAN with members")
    print(f"probes of an operation on a table it does not fit, or of operation 0: {probes}, "
          f"status reads that found the command busy: {busy_now} of {len(wanted_polls)}")
    tally.check("exercised", probes == OPERATIONS * TABLE_CODES - FITTING,
                f"{probes} probes, expected {OPERATIONS * TABLE_CODES - FITTING}")
