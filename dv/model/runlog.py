"""Reader of the testbench's run log."""


class TxFrame:
    END_NAMES = ("clean", "error-term", "error-idle", "broken")

    def __init__(self, port, cycle, lane, gap, end, preamble_ok, data):
        self.port = port
        self.cycle = cycle
        self.lane = lane
        self.gap = gap
        self.end = end
        self.preamble_ok = preamble_ok
        self.data = data

    @property
    def error(self):
        return self.end in (1, 2)

    @property
    def broken(self):
        return self.end == 3


class Pins:
    """Pins of one cycle near a block reset, each level a character (0, 1, x or z)."""

    def __init__(self, values):
        self.rst_n = values[0]
        self.awvalid, self.awready = values[1]
        self.wvalid, self.wready = values[2]
        self.arvalid, self.arready = values[3]
        self.s_tvalid, self.s_tready = values[4]
        self.m_tvalid, self.m_tready = values[5]
        self.pps_out = values[6]
        # Hex masks of the transmit strobes and of the ports whose word is not /I/ in every lane
        self.tx_strobe = values[7]
        self.tx_busy = values[8]


class RunLog:
    def __init__(self, path):
        self.rx = {}
        self.rx_end = {}
        self.tx = []
        self.violations = []
        self.cpu_beats = []
        self.injects = {}
        self.inject_aborts = []
        self.inject_abort_cycles = []
        self.writes = []
        self.reads = []
        self.polls = []
        # Cycle of the later address or data handshake of each write, read and poll above
        self.write_taken = []
        self.read_taken = []
        self.poll_taken = []
        self.pending_write = None
        self.pending_read = None
        self.pps_in = []
        self.pps_out = []
        self.aborts = []
        self.taken = []
        self.resets = []
        # (cycle, picoseconds) of each rst_n fall inside a cycle
        self.reset_falls = []
        # {cycle: Pins} around each block reset
        self.pins = {}
        # (port, cycle, speed) of each pattern change of the PCS models, per side
        self.pcs_speed = {"rx": [], "tx": []}
        self.epochs = {0: None}
        self.end = None
        self.timeout = None
        self.unparsed = []
        with open(path) as handle:
            for line in handle:
                self.parse(line.split())

    def parse(self, fields):
        if not fields:
            return
        kind, values = fields[0], fields[1:]
        if kind == "rx":
            ident, port, cycle, lane = map(int, values)
            self.rx[ident] = (port, cycle, lane)
        elif kind == "rxend":
            self.rx_end[int(values[0])] = int(values[1])
        elif kind == "tx":
            port, cycle, lane, gap, end, preamble_ok, length = map(int, values[:7])
            data = bytes.fromhex(values[7]) if length else b""
            self.tx.append(TxFrame(port, cycle, lane, gap, end, preamble_ok, data))
        elif kind == "txviol":
            self.violations.append(("tx", values))
        elif kind == "violation":
            self.violations.append(("bus", values))
        elif kind == "cpu":
            self.cpu_beats.append((int(values[0]), int(values[1], 16), int(values[2], 16),
                                   int(values[3])))
        elif kind == "inj":
            self.injects[int(values[0])] = int(values[1])
        elif kind == "injabort":
            self.inject_aborts.append(int(values[0]))
            self.inject_abort_cycles.append(int(values[1]))
        elif kind == "wr":
            issue, done = int(values[0]), int(values[1])
            self.writes.append((issue, done, int(values[2], 16), int(values[3], 16),
                                int(values[4])))
            self.write_taken.append(self.pending_write)
            self.pending_write = None
        elif kind == "rd":
            issue, done = int(values[0]), int(values[1])
            self.reads.append((issue, done, int(values[2], 16), int(values[3], 16), int(values[4])))
            self.read_taken.append(self.pending_read)
            self.pending_read = None
        elif kind == "poll":
            issue, done = int(values[0]), int(values[1])
            self.polls.append((issue, done, int(values[2], 16), int(values[3], 16), int(values[4]),
                               int(values[5])))
            self.poll_taken.append(self.pending_read)
            self.pending_read = None
        elif kind == "wa":
            self.pending_write = int(values[0])
        elif kind == "ra":
            self.pending_read = int(values[0])
        elif kind == "ppsin":
            self.pps_in.append((int(values[0]), int(values[1])))
        elif kind == "ppsout" and values[1] in ("0", "1"):
            self.pps_out.append((int(values[0]), int(values[1])))
        elif kind == "bustimeout":
            self.violations.append(("bus timeout", values))
            self.pending_write = self.pending_read = None
        elif kind == "taken":
            self.taken.append((int(values[0]), int(values[1], 16)))
        elif kind == "abort":
            self.aborts.append((int(values[0]), int(values[1], 16)))
            self.pending_write = self.pending_read = None
        elif kind == "reset":
            self.resets.append((int(values[0]), int(values[1])))
        elif kind == "resetfall":
            self.reset_falls.append((int(values[0]), int(values[1])))
        elif kind == "pins" and len(values) == 10:
            self.pins[int(values[0])] = Pins(values[1:])
        elif kind == "go":
            self.epochs[int(values[0])] = int(values[1])
        elif kind == "end":
            self.end = int(values[0])
        elif kind == "timeout":
            self.timeout = int(values[0])
        elif kind == "pcsspeed":
            self.pcs_speed[values[1]].append((int(values[0]), int(values[2]), int(values[3])))
        elif kind == "trace":
            pass
        elif kind == "stimulus_done":
            self.stimulus_done = int(values[0])
        else:
            self.unparsed.append(" ".join(fields))

    def cpu_frames(self):
        """Group CPU stream beats into (first cycle, [beats]) per tlast. A block reset ends a
        frame too, so a frame that it cuts stands alone without tlast."""
        frames = []
        current = []
        starts = [start for start, _ in self.resets[1:]]
        for beat in self.cpu_beats:
            if current and any(current[-1][0] < start <= beat[0] for start in starts):
                frames.append(current)
                current = []
            current.append(beat)
            if beat[3]:
                frames.append(current)
                current = []
        if current:
            frames.append(current)
        return frames
