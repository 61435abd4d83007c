"""Source learning, station moves, aging and the event messages they send to the CPU."""

EVENT_LEARNED = 1
EVENT_MOVED = 2
EVENT_AGED = 3
EVENT_FULL = 4
AGING_UNIT = 65536
# Unicast entries that always fit; past them an insert may find no place
GUARANTEED = 8192
# A learned or moved entry is in every table copy within this many cycles of its
# frame's end; a frame that looks it up sooner may see either entry
SETTLE = 400
# Cycles by which an aging visit may trail its tick, the update engine being busy
AGING_SLACK = 1000


class Ambiguous(Exception):
    """A frame depends on a table change whose cycle the specification leaves open."""


class Event:
    def __init__(self, kind, vid, mac, port, old_port, cycle, must=True):
        self.kind = kind
        self.vid = vid
        self.mac = mac
        self.port = port
        self.old_port = old_port
        self.cycle = cycle
        self.must = must

    def key(self):
        return (self.kind, self.vid, self.mac, self.port, self.old_port)

    def __repr__(self):
        names = {1: "learned", 2: "moved", 3: "aged", 4: "table full"}
        return (f"{names.get(self.kind, self.kind)} VID {self.vid} {self.mac.hex(':')} port "
                f"{self.port} old {self.old_port}")


def decode_event(value):
    """Fields of an event beat, and the bits outside every field."""
    fields = (value & 7, (value >> 3) & 0xFFF, ((value >> 15) & ((1 << 48) - 1)).to_bytes(6, "big"),
              (value >> 63) & 0x3F, (value >> 69) & 0x3F)
    stray = value & ~((1 << 75) - 1) & ~(1 << 127)
    return fields, stray


class Entry:
    def __init__(self, port, static, since, old_port=None):
        self.port = port
        self.static = static
        # Cycle from which the entry holds, and the last frame from its address
        self.since = since
        self.last = since
        self.old_port = old_port


class Learning:
    """Dynamic and static unicast entries over time, as seen by lookups and by learning."""

    def __init__(self, events):
        self.entries = {}
        self.events = events
        self.period = 0
        # Learned or table-full, as the run reported it, for requests whose outcome the
        # specification leaves open: a full table, or a request that may be lost
        self.outcomes = {}
        self.lossy_requests = 0
        self.inserted = 0

    def set_period(self, value):
        self.period = value

    def pass_cycles(self):
        return self.period * AGING_UNIT

    def insert(self, key, port, static, cycle):
        # Entries written by a command hold at once and start with their hit bit set
        self.inserted += key not in self.entries
        entry = Entry(port, static, -10**12)
        entry.last = cycle
        self.entries[key] = entry

    def delete(self, key):
        self.entries.pop(key, None)

    def flush_dynamic(self):
        self.entries = {key: entry for key, entry in self.entries.items() if entry.static}

    def expire(self, key, cycle):
        """Drop an entry that has surely aged by the cycle, with its event; fail if unsure."""
        entry = self.entries.get(key)
        if entry is None or entry.static or not self.period:
            return
        age = cycle - entry.last
        if age > 2 * self.pass_cycles() + AGING_SLACK:
            self.events.append(Event(EVENT_AGED, key[0], key[1], entry.port, entry.port,
                                     entry.last + 2 * self.pass_cycles()))
            del self.entries[key]
        elif age >= self.pass_cycles() - AGING_SLACK:
            raise Ambiguous(f"entry {key[1].hex(':')} VID {key[0]} may have aged by cycle {cycle}")

    def lookup(self, key, cycle):
        """Port that a DA lookup in this cycle finds, or None."""
        self.expire(key, cycle)
        entry = self.entries.get(key)
        if entry is None:
            return None
        if cycle < entry.since:
            return entry.old_port
        if cycle < entry.since + SETTLE:
            raise Ambiguous(f"entry {key[1].hex(':')} VID {key[0]} changes near cycle {cycle}")
        return entry.port

    def learn(self, key, port, end, lossy=False):
        """A good frame from the address ended on the port; requests run in frame end order.

        A lossy request may be lost to a busy lookup or learn queue, which only the
        drop counters tell.
        """
        self.expire(key, end)
        entry = self.entries.get(key)
        if entry is None and (lossy or len(self.entries) >= GUARANTEED):
            self.lossy_requests += lossy
            outcome = self.outcomes.get((key, port))
            if outcome == EVENT_LEARNED:
                self.entries[key] = Entry(port, False, end)
            if outcome in (EVENT_LEARNED, EVENT_FULL):
                self.events.append(Event(outcome, key[0], key[1], port, port, end))
            elif not lossy:
                self.events.append(Event(EVENT_LEARNED, key[0], key[1], port, port, end))
        elif entry is None:
            self.entries[key] = Entry(port, False, end)
            self.events.append(Event(EVENT_LEARNED, key[0], key[1], port, port, end))
        elif entry.static:
            return
        elif entry.port != port:
            self.events.append(Event(EVENT_MOVED, key[0], key[1], port, entry.port, end))
            moved = Entry(port, False, end, old_port=entry.port)
            self.entries[key] = moved
        else:
            # A new entry rather than a change in place, so saved tables stay as they were
            refreshed = Entry(entry.port, False, entry.since, entry.old_port)
            refreshed.last = end
            self.entries[key] = refreshed

    def finish(self, cycle):
        """Aged events of entries idle long enough by the end of the run."""
        for key in list(self.entries):
            try:
                self.expire(key, cycle)
            except Ambiguous:
                entry = self.entries[key]
                self.events.append(Event(EVENT_AGED, key[0], key[1], entry.port, entry.port,
                                         cycle, must=False))


# Aging sweep: a tick every AGING_TICK x AGING_PERIOD cycles visits one slot, in slot order over
# SWEEP_SLOTS slots. Ticks that fall due while the update engine runs a table command wait in a
# queue of AGING_QUEUE; a tick that finds the queue full is lost, so the sweep is delayed but
# never skips a slot.
AGING_TICK = 16
AGING_QUEUE = 15
SWEEP_SLOTS = 4096
BUCKET_PLACES = 2 * 1280 * 4
STASH_SLOT = 2560


def sweep_slot(index):
    """Slot of the aging sweep that visits the unicast entry at an index."""
    return index // 4 if index < BUCKET_PLACES else STASH_SLOT + index - BUCKET_PLACES


def aging_visits(period_write, period, busy, last, start_slot=0):
    """(cycle, slot) of every visit from a write of a nonzero AGING_PERIOD up to a cycle.

    busy holds the (first, last) cycles in which the update engine runs a table command. The
    first tick falls one interval after the write, and a queued visit is made in the first
    free cycle of the engine, one a cycle.
    """
    interval = AGING_TICK * period
    windows = sorted(busy)
    visits = []
    pending = []
    slot = start_slot
    tick = period_write + interval
    cycle = period_write
    position = 0
    while cycle <= last:
        if cycle == tick:
            if len(pending) < AGING_QUEUE:
                pending.append(slot)
                slot = (slot + 1) % SWEEP_SLOTS
            tick += interval
        while position < len(windows) and windows[position][1] < cycle:
            position += 1
        engaged = position < len(windows) and windows[position][0] <= cycle
        if pending and not engaged:
            visits.append((cycle, pending.pop(0)))
        cycle += 1
    return visits
