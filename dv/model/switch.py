"""Transaction-level model of the switch: settings, tables, forwarding and egress copies."""

import heapq
import math

from . import ethernet as eth
from . import registers as reg
from . import timebase as tb
from .learning import EVENT_LEARNED, Event, Learning

IDLE_MARGIN = 8
# A fast-path copy's egress is idle from this many cycles after the strobe that took its /T/,
# counted from the next strobe when /T/ is in TAIL_LANE or above
IDLE_AFTER_TAIL = 2
TAIL_LANE = 13
NEAR_REQUEST = 5
PAGES = 64
# Pages a port of the builds that differ from PAGES: the proof build has 8
BUILD_PAGES = {4: 8}
PAGE_BYTES = 256
HEADER_BYTES = 16
FCS_BYTES = 4
TX_SETTINGS_LEAD = 4
# Prefill factor k of the prefill rule by ingress and egress speed, and its cap in words
PREFILL_FACTOR = {(tb.SPEED_25G, tb.SPEED_25G): 12, (tb.SPEED_25G, tb.SPEED_10G): 10,
                  (tb.SPEED_10G, tb.SPEED_25G): 7, (tb.SPEED_10G, tb.SPEED_10G): 1}
PREFILL_CAP = 448
# After the receive side of a port rises from 10G to 25G, its frames take no fast path
# for this many cycles from the first frame's /S/
RISE_NO_FAST = 4096
# Entry places of the hashed tables: two ways of four-entry buckets and an eight-entry stash
TABLE_PLACES = {reg.TBL_UC: 2 * 1280 * 4 + 8, reg.TBL_MC: 2 * 640 * 4 + 8}


def pages(length):
    return -(-(length + HEADER_BYTES) // PAGE_BYTES)


class PortSettings:
    def __init__(self, values=None):
        self.values = dict(values or reg.PORT_RESET)

    @property
    def speed(self):
        return self.values[reg.PORT_CFG] & 1

    @property
    def cut(self):
        return (self.values[reg.PORT_CFG] >> 1) & 1

    @property
    def trailer(self):
        return (self.values[reg.PORT_CFG] >> 2) & 3

    @property
    def ptp(self):
        return (self.values[reg.PORT_CFG] >> 4) & 1

    @property
    def mtu(self):
        return self.values[reg.PORT_MTU]

    @property
    def vid(self):
        return self.values[reg.PORT_VID]

    @property
    def rx_comp(self):
        return self.values[reg.PORT_RX_COMP]

    @property
    def tx_comp(self):
        return self.values[reg.PORT_TX_COMP]


class Copy:
    """One expected egress copy; its bytes are rendered once the departure is known."""

    def __init__(self, **fields):
        self.fixed_cycle = None
        self.stomp = False
        self.bad = False
        self.must = True
        self.loose = False
        self.cut_ok = False
        self.ptp_ok = False
        self.untagged = False
        self.store_after = None
        # Granted on the fast path
        self.fast = False
        self.__dict__.update(fields)

    def render(self, timebase, departure, lane8):
        self.take_tx_settings(departure)
        body = self.body
        if self.ptp and self.ptp_ok:
            _, departure_fr = tb.port_stamp(timebase, departure, lane8, self.egress_speed,
                                            self.tx_comp)
            _, sof_fr = tb.port_stamp(timebase, self.sof_cycle, self.sof_lane8,
                                      self.ingress_speed, self.rx_comp)
            residence = (departure_fr - sof_fr) & tb.FR_MASK
            body = eth.correct_ptp(body, residence)
        if self.trailer:
            tod, _ = tb.port_stamp(timebase, self.sof_cycle, self.sof_lane8,
                                   self.ingress_speed, self.rx_comp)
            stamp = tb.split_units(tod)
            extra = (self.orig_fcs if self.trailer == 1 else b"") + eth.trailer(
                stamp, self.departure_device_id(departure), self.ingress)
            if self.untagged:
                body = eth.pad(body, eth.MIN_BODY - len(extra))
            body = body + extra
        elif self.untagged:
            body = eth.pad(body)
        return eth.stomp(body) if self.stomp else eth.with_fcs(body)

    def take_tx_settings(self, departure):
        """The copy leaves with the committed set as it stands TX_SETTINGS_LEAD cycles before
        the strobe that takes its /S/. A COMMIT counts from the first cycle of its write
        response, the cycle in which the model sees it."""
        if not getattr(self, "tx_history", None):
            return
        if not hasattr(self, "tx_at_sof"):
            self.tx_at_sof = (self.trailer, self.ptp, self.tx_comp, self.egress_speed)
        self.trailer, self.ptp, self.tx_comp, self.egress_speed = self.tx_at_sof
        for cycle, settings in getattr(self, "tx_history", ()):
            if self.sof_cycle < cycle <= departure - TX_SETTINGS_LEAD:
                self.trailer, self.ptp, self.tx_comp, self.egress_speed = (
                    settings.trailer, settings.ptp, settings.tx_comp, settings.speed)

    def departure_device_id(self, departure):
        """DEVICE_ID as it stands TX_SETTINGS_LEAD cycles before the /S/ strobe, from the history
        of its writes, and as at SOF for a copy given no history."""
        value = self.device_id
        for cycle, written in getattr(self, "device_history", None) or ():
            if self.sof_cycle < cycle <= departure - TX_SETTINGS_LEAD:
                value = written
        return value

    def uses_time(self):
        """True when any setting the copy may leave with needs the time of day."""
        trailer, ptp = getattr(self, "tx_at_sof", (self.trailer, self.ptp))[:2]
        later = [settings for cycle, settings in getattr(self, "tx_history", ())
                 if cycle > self.sof_cycle]
        return (bool(trailer) or (bool(ptp) and self.ptp_ok)
                or any(settings.trailer or (settings.ptp and self.ptp_ok) for settings in later))


class CpuCopy:
    def __init__(self, **fields):
        self.must = True
        self.__dict__.update(fields)

    def header(self, timebase):
        tod, _ = tb.port_stamp(timebase, self.sof_cycle, self.sof_lane8, self.ingress_speed,
                               self.rx_comp)
        seconds, nanoseconds, fraction = tb.split_units(tod)
        value = self.reason | (self.ingress << 8) | (self.vid << 16) | (len(self.body) << 32)
        # Stamp fields from bit 48 up, in the order the header lists them
        value |= ((fraction << 64) | (nanoseconds << 32) | (seconds & 0xFFFFFFFF)) << 48
        return value


class Switch:
    def __init__(self, num_ports, tx_phase=None, rx_phase=None):
        self.num_ports = num_ports
        self.cpu = num_ports
        self.pages = BUILD_PAGES.get(num_ports, PAGES)
        self.tx_phase = tx_phase or {port: 0 for port in range(num_ports)}
        self.rx_phase = rx_phase or {port: 0 for port in range(num_ports)}
        # A replay that knows each write's cycle applies the receive half of a COMMIT itself,
        # a cycle after the transmit half
        self.defer_receive_commit = False
        # Where the model's schedule cannot tell whether an egress was idle, a copy that only
        # the 10G early decision names may have been launched and stomped, or never sent
        self.unsure_early_launch = False
        # A replay that knows when each command completed applies its write-back itself
        self.defer_writeback = False
        # False while TBL_INDEX holds an index written back by a command, which the model does
        # not know
        self.index_known = True
        # A bad frame whose end reaches the pins before its decision cycle may have its verdict
        # before its fast-path grant, so its fast-path copies may be dropped instead of stomped
        self.verdict_before_decision = False
        # Event messages to the CPU, kept across block resets
        self.events = []
        self.reset()

    # State
    def reset(self):
        ports = range(self.num_ports + 1)
        self.globals = dict(reg.GLOBAL_RESET)
        self.staging = {address: 0 for address in reg.STAGING}
        self.shadow = {port: dict(reg.PORT_RESET) for port in ports}
        self.active = {port: PortSettings() for port in ports}
        # Receive side of the committed set, which a COMMIT reaches one cycle after the
        # transmit side
        self.received = {port: PortSettings() for port in ports}
        self.pending_receive = None
        self.learning = Learning(self.events)
        self.learning.set_period(self.globals[reg.AGING_PERIOD])
        self.now = 0
        self.multicast = {}
        everyone = (1 << (self.num_ports + 1)) - 1
        self.vlans = {1: (everyone, (1 << self.num_ports) - 1)}
        self.egress_free = {port: -10**9 for port in ports}
        self.egress_last_request = {port: -10**9 for port in ports}
        # First decision cycle that finds the egress idle when its last copy took the fast
        # path and so left on a known cycle, None otherwise
        self.egress_idle_from = {port: None for port in ports}
        # Last cycle on the wire of the latest fast-path copy to each egress, which the model
        # knows exactly, unlike the end of a copy read from the buffer
        self.fast_until = {port: -10**9 for port in ports}
        self.queued_until = {}
        # Pages held by each ingress's frames, as a heap on the cycle that frees them, and
        # their sum
        self.held = {port: [] for port in ports}
        self.held_pages = {port: 0 for port in ports}
        self.multicast_head = {port: -10**9 for port in ports}
        self.table_status = []
        self.tx_history = {port: [] for port in ports}
        self.device_history = []
        self.rx_last_speed = {port: tb.SPEED_25G for port in ports}
        self.rx_rise = {port: None for port in ports}
        # Tracker of receive speed rises, when the run follows the rule for speed changes
        rise = getattr(self, "receive_rise", None)
        self.receive_rise = type(rise)() if rise is not None else None
        self.table_result = None
        self.table_entry = None
        self.table_writeback = {}
        self.table_open = {}

    @property
    def unicast(self):
        """Unicast entries by (VID, MAC). Entries are never changed in place, so a saved
        copy of this dict can be put back."""
        return dict(self.learning.entries)

    @unicast.setter
    def unicast(self, entries):
        self.learning.entries = dict(entries)

    @property
    def device_id(self):
        return self.globals[reg.DEVICE_ID] & 0xFF

    def forward_bit(self, bit):
        return (self.globals[reg.FORWARD_CTRL] >> bit) & 1

    @property
    def ptp_mode(self):
        return (self.globals[reg.FORWARD_CTRL] >> 6) & 3

    # Register bus
    def write(self, address, data, cycle=0):
        self.now = cycle
        if address in reg.GLOBAL_MASK:
            self.globals[address] = data & reg.GLOBAL_MASK[address]
            if address == reg.AGING_PERIOD:
                self.learning.set_period(self.globals[address])
            if address == reg.DEVICE_ID:
                self.device_history.append((self.now, self.device_id))
        elif address in reg.STAGING:
            self.staging[address] = data & reg.STAGING_MASK[address]
        elif address == reg.COMMIT and data & 1:
            for port, values in self.shadow.items():
                self.active[port] = PortSettings(values)
                self.tx_history[port].append((self.now, self.active[port]))
            self.pending_receive = {port: dict(values) for port, values in self.shadow.items()}
            if not self.defer_receive_commit:
                self.commit_receive()
        elif address == reg.TBL_CMD:
            self.table_command(data & 0xF, (data >> 4) & 3, (data >> 8) & 1)
        elif reg.PORT_BASE <= address < reg.PORT_BASE + (self.num_ports + 1) * reg.PORT_STRIDE:
            port, offset = divmod(address - reg.PORT_BASE, reg.PORT_STRIDE)
            if offset in reg.PORT_MASK:
                value = data & reg.PORT_MASK[offset]
                if offset == reg.PORT_MTU:
                    value = min(max(value, reg.MTU_MIN), reg.MTU_MAX)
                self.shadow[port][offset] = value
                if offset == reg.PORT_CTRL:
                    self.active[port].values[offset] = self.shadow[port][offset]

    def commit_receive(self):
        """The receive side takes the set of the last COMMIT."""
        if self.pending_receive is None:
            return
        for port, values in self.pending_receive.items():
            self.received[port] = PortSettings(values)
        self.pending_receive = None

    def expected_read(self, address):
        """(value, mask of the bits the specification fixes, response)."""
        if not reg.mapped(address, self.num_ports):
            return 0, 0, reg.RESP_SLVERR
        if address == reg.VERSION:
            return reg.VERSION_ID, 0xFFFFFFFF, reg.RESP_OKAY
        if address in reg.GLOBAL_MASK:
            return self.globals[address], reg.GLOBAL_MASK[address], reg.RESP_OKAY
        if address in reg.STAGING:
            return self.staging[address], reg.STAGING_MASK[address], reg.RESP_OKAY
        if reg.PORT_BASE <= address < reg.CNT_BASE:
            port, offset = divmod(address - reg.PORT_BASE, reg.PORT_STRIDE)
            if offset in reg.PORT_MASK:
                return self.shadow[port][offset], reg.PORT_MASK[offset], reg.RESP_OKAY
        return 0, 0, reg.RESP_OKAY

    def table_command(self, op, table, static=1):
        # Status the command must end with, where the model can tell
        self.table_result = None
        self.table_entry = None
        # Argument registers that the command writes back when it completes, with the value
        # (None where the model cannot tell it, such as an entry's index), and those whose
        # write-back the interface leaves open, with the value they would take
        self.table_writeback = {}
        self.table_open = {}
        self.writeback_rule(op, table)
        self.table_execute(op, table, static)
        if not self.defer_writeback:
            self.apply_writeback()

    def apply_writeback(self):
        for address, value in self.table_writeback.items():
            if value is not None:
                self.staging[address] = value & reg.STAGING_MASK[address]

    def writeback_rule(self, op, table):
        """Registers written back by a command, before the model fills in their values.

        An insert that finds a place writes back TBL_INDEX, a lookup that finds its entry
        TBL_INDEX and the entry's value, a VLAN read the member and untag maps and a read by
        index the whole entry. Whether a lookup or a read also writes back the key and VID it
        already holds, whether a lookup that ends TBL_NOT_FOUND writes back anything and
        whether a delete writes back the index it found are left open. The other commands
        write back nothing.
        """
        entry = {reg.TBL_UC: (reg.TBL_PORT,), reg.TBL_MC: (reg.TBL_MAP_LO, reg.TBL_MAP_HI)}
        keys = {address: self.staging[address]
                for address in (reg.TBL_VID, reg.TBL_KEY_LO, reg.TBL_KEY_HI)}
        if table not in entry:
            if table == reg.TBL_VLAN and op == reg.TBL_OP_VLAN_READ:
                self.table_open[reg.TBL_VID] = self.staging[reg.TBL_VID]
                for address in (reg.TBL_MAP_LO, reg.TBL_MAP_HI, reg.TBL_UNTAG_LO,
                                reg.TBL_UNTAG_HI):
                    self.table_writeback[address] = None
            return
        if op == reg.TBL_OP_INSERT:
            self.table_writeback[reg.TBL_INDEX] = None
        elif op == reg.TBL_OP_LOOKUP:
            self.table_writeback[reg.TBL_INDEX] = None
            for address in entry[table]:
                self.table_writeback[address] = None
            self.table_open.update(keys)
        elif op == reg.TBL_OP_READ_INDEX:
            # The model does not place entries, so the entry read is the case's to judge
            for address in list(keys) + list(entry[table]) + [reg.TBL_INDEX]:
                self.table_open[address] = None
        elif op == reg.TBL_OP_DELETE:
            self.table_open[reg.TBL_INDEX] = None

    def table_execute(self, op, table, static):
        vid = self.staging[reg.TBL_VID]
        key = self.staging[reg.TBL_KEY_LO] | (self.staging[reg.TBL_KEY_HI] << 32)
        port_map = self.staging[reg.TBL_MAP_LO] | (self.staging[reg.TBL_MAP_HI] << 32)
        untag = self.staging[reg.TBL_UNTAG_LO] | (self.staging[reg.TBL_UNTAG_HI] << 32)
        # Bad arguments change nothing
        if op > reg.TBL_OP_FLUSH_DYNAMIC or (table > reg.TBL_VLAN and op):
            self.table_result = reg.TBL_BAD_ARG
            self.table_writeback = {}
            self.table_open = {}
            return
        group_mac = (key >> 40) & 1
        if table == reg.TBL_UC and op == reg.TBL_OP_INSERT and (
                group_mac or self.staging[reg.TBL_PORT] > self.num_ports):
            self.table_result = reg.TBL_BAD_ARG
            self.table_writeback = {}
            self.table_open = {}
            return
        if table == reg.TBL_MC and op in (reg.TBL_OP_INSERT, reg.TBL_OP_DELETE,
                                          reg.TBL_OP_LOOKUP) and (key & 0xFFFFFFFF) >> 28 != 0xE:
            self.table_result = reg.TBL_BAD_ARG
            self.table_writeback = {}
            self.table_open = {}
            return
        vlan_op = op in (reg.TBL_OP_VLAN_WRITE, reg.TBL_OP_VLAN_READ)
        if op and vlan_op != (table == reg.TBL_VLAN):
            self.table_result = reg.TBL_BAD_ARG
            self.table_writeback = {}
            self.table_open = {}
            return

        if op == reg.TBL_OP_READ_INDEX and not self.index_known:
            return
        places = TABLE_PLACES.get(table, 0)
        if op == reg.TBL_OP_READ_INDEX and self.staging[reg.TBL_INDEX] >= places:
            self.table_result = reg.TBL_BAD_ARG
            self.table_writeback = {}
            self.table_open = {}
            return

        mac_key = (vid, key.to_bytes(6, "big"))
        if table == reg.TBL_UC and op in (reg.TBL_OP_INSERT, reg.TBL_OP_DELETE,
                                          reg.TBL_OP_LOOKUP):
            found = self.learning.lookup(mac_key, self.now)
            if op == reg.TBL_OP_INSERT:
                self.table_result = reg.TBL_OK if found is None else reg.TBL_EXISTS
            elif found is None:
                self.table_result = reg.TBL_NOT_FOUND
            else:
                self.table_result = reg.TBL_OK
                if op == reg.TBL_OP_LOOKUP:
                    self.table_writeback[reg.TBL_PORT] = found
                    self.table_entry = self.learning.entries[mac_key].static
        if table == reg.TBL_MC and op in (reg.TBL_OP_INSERT, reg.TBL_OP_DELETE,
                                          reg.TBL_OP_LOOKUP):
            present = (vid, key & 0xFFFFFFFF) in self.multicast
            if op == reg.TBL_OP_INSERT:
                self.table_result = reg.TBL_EXISTS if present else reg.TBL_OK
            else:
                self.table_result = reg.TBL_OK if present else reg.TBL_NOT_FOUND
            if op == reg.TBL_OP_LOOKUP and present:
                group_map = self.multicast[(vid, key & 0xFFFFFFFF)]
                self.table_writeback[reg.TBL_MAP_LO] = group_map & 0xFFFFFFFF
                self.table_writeback[reg.TBL_MAP_HI] = group_map >> 32
        if op == reg.TBL_OP_LOOKUP and self.table_result == reg.TBL_NOT_FOUND:
            # What a lookup that finds nothing writes back is left open
            self.table_open.update(dict.fromkeys(self.table_writeback))
            self.table_writeback = {}
        if op == reg.TBL_OP_VLAN_READ:
            members, untag = self.vlans.get(vid, (0, 0))
            self.table_writeback.update({
                reg.TBL_MAP_LO: members & 0xFFFFFFFF, reg.TBL_MAP_HI: members >> 32,
                reg.TBL_UNTAG_LO: untag & 0xFFFFFFFF, reg.TBL_UNTAG_HI: untag >> 32})
        if op == reg.TBL_OP_INSERT and table == reg.TBL_UC:
            self.learning.insert(mac_key, self.staging[reg.TBL_PORT], static, self.now)
        elif op == reg.TBL_OP_INSERT and table == reg.TBL_MC:
            self.multicast[(vid, key & 0xFFFFFFFF)] = port_map
        elif op == reg.TBL_OP_DELETE and table == reg.TBL_UC:
            self.learning.delete(mac_key)
        elif op == reg.TBL_OP_FLUSH_DYNAMIC and table == reg.TBL_UC:
            self.learning.flush_dynamic()
        elif op == reg.TBL_OP_DELETE and table == reg.TBL_MC:
            self.multicast.pop((vid, key & 0xFFFFFFFF), None)
        elif op == reg.TBL_OP_VLAN_WRITE:
            self.vlans[vid] = (port_map, untag)

    # Forwarding
    def forward(self, ingress, frame):
        """Port map, untag map, CPU reason, VID and class of a frame from an Ethernet port."""
        parsed = eth.Parsed(frame)
        settings = self.received[ingress]
        vid = parsed.vid if parsed.tagged and parsed.vid else settings.vid
        members, untag = self.vlans.get(vid, (0, 0))
        cpu_bit = 1 << self.cpu
        decision = {"vid": vid, "untag": untag, "reason": reg.CPU_REASON_NONE,
                    "mc_class": parsed.multicast, "drop": None, "map": 0}
        if not (members >> ingress) & 1:
            decision["drop"] = "vlan"
            return decision
        # A flood reaches every member, the CPU included when it is one
        flood = members
        if parsed.broadcast:
            port_map = flood
            decision["reason"] = reg.CPU_REASON_BCAST
            if self.forward_bit(4):
                port_map |= cpu_bit
        elif parsed.multicast:
            hit = None
            if parsed.ipv4_multicast:
                hit = self.multicast.get((vid, parsed.ip_dst))
            if hit is not None:
                port_map = hit
                if hit & cpu_bit:
                    decision["reason"] = reg.CPU_REASON_TABLE
            else:
                port_map = flood if self.forward_bit(2) else 0
                decision["reason"] = reg.CPU_REASON_MC_MISS
                if self.forward_bit(3):
                    port_map |= cpu_bit
        else:
            hit = self.learning.lookup((vid, parsed.da), self.now)
            if hit is not None:
                port_map = 1 << hit
                if hit == self.cpu:
                    decision["reason"] = reg.CPU_REASON_TABLE
            else:
                port_map = flood if self.forward_bit(0) else 0
                decision["reason"] = reg.CPU_REASON_UC_MISS
                if self.forward_bit(1):
                    port_map |= cpu_bit
        port_map &= members
        port_map &= ~(1 << ingress)
        if parsed.igmp and self.forward_bit(5):
            port_map = cpu_bit
            decision["reason"] = reg.CPU_REASON_IGMP
        if parsed.ptp_event and self.ptp_mode == 1:
            port_map |= cpu_bit
            decision["reason"] = reg.CPU_REASON_PTP
        elif parsed.ptp_event and self.ptp_mode == 2:
            port_map = cpu_bit
            decision["reason"] = reg.CPU_REASON_PTP
        if not port_map & cpu_bit:
            decision["reason"] = reg.CPU_REASON_NONE
        decision["map"] = port_map
        return decision

    def early_map(self, ingress, frame, decision):
        """Ports that the 10G early decision drives, from the first 16 frame bytes."""
        da = bytes(frame[:6])
        members, _ = self.vlans.get(decision["vid"], (0, 0))
        if da == b"\xff" * 6:
            port_map = members
            if self.forward_bit(4):
                port_map |= 1 << self.cpu
        elif da[:1] and da[0] & 1:
            # Every group of the VID behind this MAC address, since the IPv4 header is unseen
            port_map = 0
            low_bits = int.from_bytes(da[3:], "big") & 0x7FFFFF
            found = False
            if da[:3] == b"\x01\x00\x5e":
                for (vid, group), group_map in self.multicast.items():
                    if vid == decision["vid"] and group & 0x7FFFFF == low_bits:
                        port_map |= group_map
                        found = True
            if not found:
                port_map = members if self.forward_bit(2) else 0
                if self.forward_bit(3):
                    port_map |= 1 << self.cpu
        else:
            hit = self.learning.lookup((decision["vid"], da), self.now)
            if hit is not None:
                port_map = 1 << hit
            else:
                port_map = members if self.forward_bit(0) else 0
                if self.forward_bit(1):
                    port_map |= 1 << self.cpu
        return port_map & members & ~(1 << ingress)

    def verdict(self, ingress, frame, code_error):
        """RX verdict and the bytes the egress sees before its own FCS."""
        mtu = self.received[ingress].mtu
        oversize = len(frame) > mtu
        if oversize:
            body, orig_fcs = frame[:mtu - 4], frame[mtu - 4:mtu]
        else:
            body, orig_fcs = frame[:-4], frame[-4:]

        # One reason per frame, code error first. A /S/ right after the SFD ends a frame of no
        # bytes, which is still a code error.
        if 0 <= code_error < max(min(len(frame), mtu), 1):
            return "code", body, orig_fcs
        if oversize:
            return "oversize", body, orig_fcs
        if len(frame) < eth.FRAME_MIN:
            return "runt", frame[:-4], frame[-4:]
        if not eth.fcs_ok(frame):
            return "fcs", frame[:-4], frame[-4:]
        return None, frame[:-4], frame[-4:]

    def edit_body(self, body, tagged, untag_bit):
        if tagged and untag_bit:
            return eth.untag(body)
        return bytes(body)

    # Frames from Ethernet ports
    def receive(self, record, sof, lane8, eof):
        ingress = record["port"]
        frame = bytes.fromhex(record["data"])
        settings = self.received[ingress]
        self.now = sof
        decision = self.forward(ingress, frame)
        error, body, orig_fcs = self.verdict(ingress, frame, record["code_error"])
        parsed = eth.Parsed(frame)
        decided = tb.strobe_after(sof, tb.DECISION_VALID[settings.speed], settings.speed,
                                  self.rx_phase.get(ingress, 0)) + tb.DECISION_DELAY
        # Copies left to the buffer at the decision, by egress, with the end of the fast-path
        # copy that each still waits behind
        result = {"decision": decision, "error": error, "copies": [], "cpu": None,
                  "decision_stomps": 0, "speed_holds": 0, "decided": decided,
                  "speed": settings.speed, "queued": {}}
        if settings.speed == tb.SPEED_25G and self.rx_last_speed[ingress] == tb.SPEED_10G:
            self.rx_rise[ingress] = sof
        self.rx_last_speed[ingress] = settings.speed
        rising = (self.rx_rise[ingress] is not None
                  and 0 <= sof - self.rx_rise[ingress] < RISE_NO_FAST)
        # A frame soon after its port's receive speed rose to 25G takes no fast path
        rise_blocked = False
        if self.receive_rise is not None:
            rise_blocked = self.receive_rise.observe(ingress, sof, settings.speed)
        result["rise_blocked"] = rise_blocked
        if decision["drop"] or not self.active[ingress].values[reg.PORT_CTRL] & 1:
            return result
        in_speed = settings.speed

        # Only a good frame of a VLAN member teaches, once it has ended
        learn = (settings.values[reg.PORT_CFG] >> 5) & 1
        if learn and error is None and not parsed.sa[0] & 1 and any(parsed.sa):
            if record.get("learn_race"):
                # A CPU insert of the same entry meets this learn and either may go first,
                # so the case judges the entry and only a learned event may be seen
                self.events.append(Event(EVENT_LEARNED, decision["vid"], parsed.sa, ingress,
                                         ingress, eof, must=False))
            else:
                self.learning.learn((decision["vid"], parsed.sa), ingress, eof,
                                    record.get("learn_lossy", False))

        # Admission reserves an MTU-sized frame; while stored frames may still fill the
        # buffer, the model cannot tell whether this one is admitted
        held = self.held[ingress]
        while held and held[0][0] <= sof:
            self.held_pages[ingress] -= heapq.heappop(held)[1]
        in_use = self.held_pages[ingress]
        crowded = in_use + pages(settings.mtu) > PAGES
        result["crowded"] = crowded
        result["mtu"] = settings.mtu
        last_departure = eof

        final_map = decision["map"]
        early_map = final_map
        if in_speed == tb.SPEED_10G:
            early_map = self.early_map(ingress, frame, decision)
        # A frame ended by /S/ right after its SFD has no DA, so the interface leaves its map
        # open: every member may get a stomped copy, and each such egress may be busy with it
        open_map = not frame
        if open_map:
            members, _ = self.vlans.get(decision["vid"], (0, 0))
            final_map = early_map = members & ~(1 << ingress)
        ptp_ok = eth.ptp_correctable(frame)
        verdict_early = False
        if self.verdict_before_decision and error is not None:
            end = eof
            if 0 <= record["code_error"] < len(frame):
                # The first control character ends what the MAC can trust
                word = ((8 if lane8 else 0) + 8 + record["code_error"]) // 16
                end = min(end, tb.strobe_after(sof, word, in_speed,
                                               self.rx_phase.get(ingress, 0)))
            # A frame that may be decided late may also end bad before its decision
            verdict_early = end < decided + record.get("late_decision", 0)

        for egress in range(self.num_ports):
            in_final = (final_map >> egress) & 1
            in_early = (early_map >> egress) & 1
            if not in_final and not in_early:
                continue
            out = self.active[egress]
            edited = self.edit_body(body, parsed.tagged, (decision["untag"] >> egress) & 1)
            copy = Copy(frame_id=record["id"], ingress=ingress, egress=egress,
                        mc_class=decision["mc_class"], body=edited, orig_fcs=orig_fcs,
                        trailer=out.trailer, ptp=out.ptp, tx_comp=out.tx_comp,
                        egress_speed=out.speed, ingress_speed=in_speed, rx_comp=settings.rx_comp,
                        sof_cycle=sof, sof_lane8=lane8, device_id=self.device_id,
                        must=record.get("must", True), ptp_ok=ptp_ok, ingress_mtu=settings.mtu,
                        untagged=len(edited) < len(body), tx_history=self.tx_history[egress])
            copy.ingress_cut = settings.cut
            queue_key = (ingress, egress, decision["mc_class"])
            if self.egress_idle_from[egress] is not None:
                tail_gone = decided >= self.egress_idle_from[egress]
            else:
                tail_gone = self.egress_free[egress] + IDLE_MARGIN <= sof
            idle = (tail_gone
                    and self.egress_last_request[egress] + NEAR_REQUEST <= sof
                    and self.queued_until.get(queue_key, -10**9) + IDLE_MARGIN <= sof)
            fast = (settings.cut and out.speed == in_speed and idle and in_early and not rising
                    and not rise_blocked)
            # A COMMIT between the frame's SOF and its decision may still bring the egress to
            # the frame's speed, which the fast path compares in D - 2 and D - 1
            copy.fast_but_speed = (settings.cut and out.speed != in_speed and idle and in_early
                                   and not rising and not rise_blocked)
            copy.decided = decided
            unsure = False
            if open_map:
                # A bad frame never leaves from the buffer, so only a fast-path copy can be sent
                if not (settings.cut and out.speed == in_speed and not rising
                        and not rise_blocked):
                    continue
                unsure = True
                fast = True
            elif not in_final and not fast:
                # Only a copy that the early decision launched can be stomped by the final one
                if not (self.unsure_early_launch and settings.cut and out.speed == in_speed
                        and in_early and not rising and not rise_blocked):
                    continue
                unsure = True
                fast = True
            if fast:
                copy.fast = True
                copy.fixed_cycle = tb.first_strobe(sof + tb.L_LAUNCH[in_speed], out.speed,
                                                   self.tx_phase[egress])
                copy.fast_decided = decided
                copy.rx_eof = eof
                start = copy.fixed_cycle
            else:
                stored = not settings.cut or out.speed > in_speed
                if stored:
                    copy.store_after = eof
                start = max(self.egress_free[egress] + 1,
                            eof + 4 if stored else sof + tb.L_LAUNCH[in_speed])
                if not stored:
                    # A buffered cut-through copy cannot leave before its prefill has arrived,
                    # which keeps its egress busy well past the launch cycle of a long frame
                    start = max(start, min(eof, self.prefill_arrival(sof, settings, out)))
                if decision["mc_class"]:
                    # The multicast queue serves its frames in order, one head at a time
                    start = max(start, self.multicast_head[ingress])
                    self.multicast_head[ingress] = start
                self.queued_until[queue_key] = start
            if in_final and not fast:
                result["queued"][egress] = self.fast_until[egress]
            copy.bad = error is not None
            if error:
                copy.stomp = True
                if copy.store_after is not None:
                    # A stored copy of a bad frame is dropped, never sent
                    self.egress_free[egress] = max(self.egress_free[egress], sof)
                    self.egress_idle_from[egress] = None
                    continue
                if not fast or verdict_early:
                    copy.must = False
            if not in_final:
                copy.stomp = True
                copy.decision_stomp = True
                if unsure or result["decision_stomps"] is None:
                    result["decision_stomps"] = None
                else:
                    result["decision_stomps"] += 1
            if unsure:
                copy.must = False
                copy.fixed_cycle = None
            if error == "oversize" or error == "code":
                copy.loose = True
            if crowded and not fast:
                copy.must = False
            sent = max(len(edited), eth.MIN_BODY) if copy.untagged else len(edited)
            wire = 8 + sent + 4 + 12 + (16 if out.trailer else 0)
            duration = math.ceil(wire / tb.bytes_per_cycle(out.speed))
            before = self.egress_free[egress]
            self.egress_free[egress] = start + duration + (0 if fast else 16)
            self.egress_idle_from[egress] = None
            if unsure:
                # Busy until the later of the two, so no later copy is given a fixed cycle
                self.egress_free[egress] = max(before, self.egress_free[egress])
            elif fast:
                self.egress_idle_from[egress] = self.idle_after(egress, copy.fixed_cycle, edited,
                                                                copy.untagged, out)
                self.fast_until[egress] = start + duration
            copy.model_end = start + duration
            last_departure = max(last_departure, start + duration)
            self.egress_last_request[egress] = sof
            result["copies"].append(copy)

        heapq.heappush(self.held[ingress], (last_departure + 16, pages(len(frame))))
        self.held_pages[ingress] += pages(len(frame))

        if (decision["map"] >> self.cpu) & 1:
            result["queued"][self.cpu] = None
        if (decision["map"] >> self.cpu) & 1 and not error:
            result["cpu"] = CpuCopy(frame_id=record["id"], ingress=ingress,
                                    reason=decision["reason"], vid=decision["vid"],
                                    body=bytes(body), sof_cycle=sof, sof_lane8=lane8,
                                    ingress_speed=in_speed, rx_comp=settings.rx_comp,
                                    mc_class=decision["mc_class"],
                                    must=record.get("cpu_must", True))
        return result

    def prefill_arrival(self, sof, settings, out):
        """Cycle by which the frame words of a copy's prefill threshold have arrived."""
        whole = (settings.mtu + 31) >> 4
        factor = PREFILL_FACTOR[(settings.speed, out.speed)]
        prefill = min(whole, ((whole * factor + 15) >> 4) + 8, PREFILL_CAP)
        # The threshold counts the copy's header word besides the frame's own words
        return sof + int((8 + (prefill - 1) * 16) / tb.bytes_per_cycle(settings.speed))

    def idle_after(self, egress, start, edited, untagged, out):
        """First decision cycle after a fast-path copy whose /S/ leaves in lane 8 at start."""
        extra = {1: 16, 2: 12}.get(out.trailer, 0)
        body = len(edited)
        if untagged:
            body = max(body, eth.MIN_BODY - extra)
        length = body + extra + 4
        phase = self.tx_phase.get(egress, 0)
        # /S/ and the preamble fill lanes 8 to 15, so /T/ follows 16 + length lanes on
        tail = tb.strobe_after(start, (16 + length) // 16, out.speed, phase)
        if (16 + length) % 16 >= TAIL_LANE:
            tail = tb.strobe_after(tail, 1, out.speed, phase)
        return tail + IDLE_AFTER_TAIL

    # Frames from the CPU
    def inject(self, record, accept):
        body = bytes.fromhex(record["body"])
        parsed = eth.Parsed(body)
        result = {"copies": []}
        # A frame that needs more pages than a buffer holds is dropped at its header
        if pages(len(body) + FCS_BYTES) > self.pages:
            result["inject_dropped"] = True
            return result
        for egress in range(self.num_ports):
            if not (record["map"] >> egress) & 1:
                continue
            out = self.active[egress]
            copy = Copy(frame_id=record["id"], ingress=self.cpu, egress=egress,
                        mc_class=parsed.multicast, body=body,
                        orig_fcs=eth.fcs(body), trailer=out.trailer, ptp=out.ptp,
                        tx_comp=out.tx_comp, egress_speed=out.speed,
                        ingress_speed=tb.SPEED_25G, rx_comp=0, sof_cycle=accept,
                        sof_lane8=False, device_id=self.device_id,
                        must=record.get("must", True), ptp_ok=eth.ptp_correctable(body),
                        tx_history=self.tx_history[egress])
            copy.store_after = accept
            self.egress_free[egress] = max(self.egress_free[egress], accept) + 400
            self.egress_idle_from[egress] = None
            self.egress_last_request[egress] = accept
            result["copies"].append(copy)
        return result
