"""Scenario of one top-level run, written as the testbench's command file."""

import json
import os

from . import registers as reg
from .ethernet import with_fcs

RESET_CYCLES = 16
# code_error of a frame whose data ends with the /S/ of the next frame of its port in place of
# /T/. Its data must end just before lane 0 or 8.
START_INSIDE = -2
# code_error of a frame that ends with /T/ and is followed by the next frame of its port in the
# first lane 0 or 8 after that /T/, with a gap of 1 to 8 bytes whatever the deficit
CLOSE_FOLLOW = -3
# code_error of CONTROL_END - c: the frame ends after its data with the control character c in
# place of /T/, and the next frame of its port follows as after CLOSE_FOLLOW
CONTROL_END = -256


def control_end(character):
    return CONTROL_END - character


class Stimulus:
    def __init__(self, name, num_ports, seed=1):
        self.name = name
        self.num_ports = num_ports
        self.seed = seed
        self.pcs = {port: {"speed": 1, "rx_phase": 0, "tx_phase": 0} for port in range(num_ports)}
        self.commands = []
        self.frames = []
        self.injects = []
        self.epoch = 0
        self.drain = 3000
        self.cpu_ready_percent = 100
        self.notes = {}

    # PCS models
    def set_speed(self, port, speed, rx_phase=0, tx_phase=0):
        self.pcs[port] = {"speed": speed, "rx_phase": rx_phase, "tx_phase": tx_phase}

    def change_speed(self, port, speed, cycle):
        """Both PCS models of a port change pattern at a cycle of the current epoch."""
        self.commands.append(("speed", self.epoch, cycle, port, speed))

    def change_speed_at_gap(self, port, speed, cycle):
        """Both PCS models of a port take a new speed at their first frame gap after the next
        COMMIT from the given cycle on: receive from its write cycle plus 3, transmit plus 7."""
        self.commands.append(("speedgap", self.epoch, cycle, port, speed))

    # Register bus
    def write(self, address, data, cycle=0):
        self.commands.append(("wr", self.epoch, cycle, address, data))

    def read(self, address, cycle=0, check=True):
        self.commands.append(("rd", self.epoch, cycle, address, int(check)))

    def poll(self, address, mask, value, cycle=0, limit=20000):
        self.commands.append(("poll", self.epoch, cycle, address, mask, value, limit))

    def go(self):
        """Start a new epoch: later cycles count from the moment the bus gets here."""
        self.epoch += 1
        self.commands.append(("go", self.epoch))

    def block_reset(self, cycle, length=8, offset_ps=0):
        """rst_n low for length cycles; with offset_ps it falls that long after the clock edge
        that starts the first of them."""
        self.commands.append(("reset", self.epoch, cycle, length, offset_ps))

    def pps(self, level, cycle=0):
        """Drive pps_in to level from the given cycle of the current epoch on."""
        self.commands.append(("pps", self.epoch, cycle, int(level)))

    def cpu_ready(self, percent, cycle=0):
        self.commands.append(("ready", self.epoch, cycle, percent))

    # Common sequences
    def wait_init(self):
        self.poll(reg.STATUS, 0x1, 0x1)

    def port_config(self, port, speed=1, cut=1, trailer=0, ptp=0, learn=0, mtu=None,
                    rx_comp=None, tx_comp=None, vid=None):
        value = speed | (cut << 1) | (trailer << 2) | (ptp << 4) | (learn << 5)
        self.write(reg.port_reg(port, reg.PORT_CFG), value)
        if mtu is not None:
            self.write(reg.port_reg(port, reg.PORT_MTU), mtu)
        if rx_comp is not None:
            self.write(reg.port_reg(port, reg.PORT_RX_COMP), rx_comp)
        if tx_comp is not None:
            self.write(reg.port_reg(port, reg.PORT_TX_COMP), tx_comp)
        if vid is not None:
            self.write(reg.port_reg(port, reg.PORT_VID), vid)
        if port < self.num_ports:
            self.pcs[port]["speed"] = speed

    def commit(self):
        self.write(reg.COMMIT, 1)

    def table_command(self, op, table, static=1):
        self.write(reg.TBL_CMD, op | (table << 4) | (static << 8))
        self.poll(reg.TBL_STATUS, 0x3, 0x2)

    def uc_insert(self, vid, mac, port):
        value = int.from_bytes(mac, "big")
        self.write(reg.TBL_VID, vid)
        self.write(reg.TBL_KEY_LO, value & 0xFFFFFFFF)
        self.write(reg.TBL_KEY_HI, value >> 32)
        self.write(reg.TBL_PORT, port)
        self.table_command(reg.TBL_OP_INSERT, reg.TBL_UC)

    def mc_insert(self, vid, group, port_map):
        self.write(reg.TBL_VID, vid)
        self.write(reg.TBL_KEY_LO, group)
        self.write(reg.TBL_KEY_HI, 0)
        self.write(reg.TBL_MAP_LO, port_map & 0xFFFFFFFF)
        self.write(reg.TBL_MAP_HI, port_map >> 32)
        self.table_command(reg.TBL_OP_INSERT, reg.TBL_MC)

    def vlan_write(self, vid, members, untag):
        self.write(reg.TBL_VID, vid)
        self.write(reg.TBL_MAP_LO, members & 0xFFFFFFFF)
        self.write(reg.TBL_MAP_HI, members >> 32)
        self.write(reg.TBL_UNTAG_LO, untag & 0xFFFFFFFF)
        self.write(reg.TBL_UNTAG_HI, untag >> 32)
        self.table_command(reg.TBL_OP_VLAN_WRITE, reg.TBL_VLAN)

    def read_counters(self, ports, names, cycle=0):
        """Read 64-bit counters, LO then HI, the first read at the given cycle."""
        first = True
        for port in ports:
            for name in names:
                address = reg.counter_reg(port, name)
                self.read(address, cycle=cycle if first else 0, check=False)
                self.read(address + 4, check=False)
                first = False

    def cpu_port_map(self):
        return 1 << self.num_ports

    # Traffic
    def frame(self, port, cycle, data, lane=-1, fcs=True, code_error=-1, must=True,
              cpu_must=None):
        """Queue a frame on an RX port; data is the frame without FCS when fcs is set."""
        raw = with_fcs(data) if fcs else bytes(data)
        ident = len(self.frames) + len(self.injects)
        self.frames.append({
            "id": ident, "port": port, "epoch": self.epoch, "cycle": cycle, "lane": lane,
            "data": raw.hex(), "code_error": code_error, "must": must,
            "cpu_must": must if cpu_must is None else cpu_must,
        })
        return ident

    def inject(self, cycle, port_map, body, must=True):
        """Queue a CPU frame (without FCS) for the ports in port_map."""
        header = (len(body) & 0x3FFF) | (port_map << 64)
        beat = header.to_bytes(16, "little")
        ident = len(self.frames) + len(self.injects)
        self.injects.append({
            "id": ident, "epoch": self.epoch, "cycle": cycle, "map": port_map,
            "body": bytes(body).hex(), "beats": (beat + bytes(body)).hex(), "must": must,
        })
        return ident

    # Output
    def save(self, folder):
        os.makedirs(folder, exist_ok=True)
        lines = [f"ports {self.num_ports}"]
        for port, pcs in sorted(self.pcs.items()):
            lines.append(f"pcs {port} {pcs['speed']} {pcs['rx_phase']} {pcs['tx_phase']}")
        lines.append(f"ready 0 0 {self.cpu_ready_percent}")
        for command in self.commands:
            kind = command[0]
            if kind == "wr":
                lines.append(f"wr {command[1]} {command[2]} {command[3]:x} {command[4]:x}")
            elif kind == "rd":
                lines.append(f"rd {command[1]} {command[2]} {command[3]:x}")
            elif kind == "poll":
                lines.append("poll {} {} {:x} {:x} {:x} {}".format(*command[1:]))
            elif kind == "go":
                lines.append(f"go {command[1]}")
            elif kind == "reset" and command[4]:
                lines.append("areset {} {} {} {}".format(*command[1:]))
            elif kind == "reset":
                lines.append(f"reset {command[1]} {command[2]} {command[3]}")
            elif kind in ("speed", "speedgap"):
                lines.append("{} {} {} {} {}".format(*command))
            elif kind == "ready":
                lines.append(f"ready {command[1]} {command[2]} {command[3]}")
            elif kind == "pps":
                lines.append(f"pps {command[1]} {command[2]} {command[3]}")
        for frame in self.frames:
            length = len(frame["data"]) // 2
            # A frame ended by /S/ right after its SFD has no bytes, and its empty hex string
            # is written as a single character that the testbench reads as no bytes
            lines.append("frame {id} {port} {epoch} {cycle} {lane} {code_error} ".format(**frame)
                         + f"{length} {frame['data'] or '-'}")
        for inject in self.injects:
            length = len(inject["beats"]) // 2
            lines.append("inject {id} {epoch} {cycle} ".format(**inject)
                         + f"{length} {inject['beats']}")
        lines.append(f"drain {self.drain}")
        with open(os.path.join(folder, "stimulus.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        scenario = {
            "name": self.name, "num_ports": self.num_ports, "seed": self.seed,
            "pcs": {str(port): pcs for port, pcs in self.pcs.items()},
            "commands": self.commands, "frames": self.frames, "injects": self.injects,
            "notes": self.notes,
        }
        with open(os.path.join(folder, "scenario.json"), "w") as handle:
            json.dump(scenario, handle)
