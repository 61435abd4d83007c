"""A read of TBL_STATUS right after TBL_CMD, and argument writes while a command is busy."""

from common import configure, new_case
from model import packets
from model import registers as reg

REPEATS = 6
PORTS = (1, 2, 3, 5, 6, 7)
# Value a write puts into a written-back register while the command runs
OVERWRITE_PORT = 4
OVERWRITE_INDEX = 0x3FFF


def key(index):
    return packets.mac_bytes(packets.mac(0x5000 + index))


def set_key(stimulus, mac, port=None):
    value = int.from_bytes(mac, "big")
    stimulus.write(reg.TBL_VID, 1)
    stimulus.write(reg.TBL_KEY_LO, value & 0xFFFFFFFF)
    stimulus.write(reg.TBL_KEY_HI, value >> 32)
    if port is not None:
        stimulus.write(reg.TBL_PORT, port)


def command(stimulus, op):
    stimulus.write(reg.TBL_CMD, op | (reg.TBL_UC << 4) | (1 << 8))


def build(seed, ports=8):
    stimulus, rng = new_case("table_status_edge", 8, seed)
    configure(stimulus)
    stimulus.go()
    for repeat in range(REPEATS):
        present = key(2 * repeat)
        absent = key(2 * repeat + 1)

        # An insert and a lookup, each after a command that ended NOT_FOUND, read at once
        set_key(stimulus, absent)
        stimulus.table_command(reg.TBL_OP_LOOKUP, reg.TBL_UC)
        set_key(stimulus, present, PORTS[repeat])
        command(stimulus, reg.TBL_OP_INSERT)
        stimulus.read(reg.TBL_STATUS, check=False)
        stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
        set_key(stimulus, absent)
        stimulus.table_command(reg.TBL_OP_LOOKUP, reg.TBL_UC)
        set_key(stimulus, present)
        command(stimulus, reg.TBL_OP_LOOKUP)
        stimulus.read(reg.TBL_STATUS, check=False)
        stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
        stimulus.read(reg.TBL_INDEX, check=False)

        # The same lookup again, with the written-back port and index written by software in
        # the next two accesses, the first of which lands where the read above found it busy
        command(stimulus, reg.TBL_OP_LOOKUP)
        stimulus.write(reg.TBL_PORT, OVERWRITE_PORT)
        stimulus.write(reg.TBL_INDEX, OVERWRITE_INDEX)
        stimulus.poll(reg.TBL_STATUS, 0x3, 0x2)
        stimulus.read(reg.TBL_PORT, check=False)
        stimulus.read(reg.TBL_INDEX, check=False)
    stimulus.drain = 200
    return stimulus


def check(tally, expected, log, matcher, scenario):
    """Each repeat leaves five reads in order: the status after the insert and after the first
    lookup, the index that lookup found, and the port and index after the second lookup."""
    reads = [data for _, _, _, data, _ in log.reads]
    raced = 0
    for repeat in range(REPEATS):
        group = reads[5 * repeat:5 * repeat + 5]
        if len(group) < 5:
            tally.check("reads", False, f"repeat {repeat}: {len(group)} reads of 5 in the log")
            return
        after_insert, after_lookup, found, port, index = group

        # Right after TBL_CMD: busy, or done with the new command's status, never the old one
        for name, status in (("insert", after_insert), ("lookup", after_lookup)):
            busy, done, code = status & 1, (status >> 1) & 1, (status >> 2) & 7
            tally.check("status", busy or (done and code == reg.TBL_OK),
                        f"repeat {repeat}: TBL_STATUS read right after the {name} command "
                        f"gives {status:03x} (busy {busy}, done {done}, status {code}), and "
                        "the command before ended NOT_FOUND")

        # The port written while the lookup is busy gives way to the lookup's result
        if after_lookup & 1:
            raced += 1
            tally.check("write-back", port == PORTS[repeat],
                        f"repeat {repeat}: TBL_PORT reads {port} after the lookup, written "
                        f"{OVERWRITE_PORT} while it was busy, entry port {PORTS[repeat]}")
        else:
            tally.check("write-back", port in (PORTS[repeat], OVERWRITE_PORT),
                        f"repeat {repeat}: TBL_PORT reads {port}")
        tally.check("write-back", index in (found, OVERWRITE_INDEX),
                    f"repeat {repeat}: TBL_INDEX reads {index:#x}, the lookup found {found:#x} "
                    f"and software wrote {OVERWRITE_INDEX:#x}")
    print(f"argument writes that met a busy lookup: {raced} of {REPEATS}")
    tally.check("exercised", raced > 0, "no lookup was still busy at the next access, so the "
                "write-back race was not run")
