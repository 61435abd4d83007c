#!/usr/bin/env python3
"""Compares a top-level run with the reference model and decodes its egress with tshark."""

import argparse
import bisect
import importlib
import json
import os
import struct
import subprocess
import sys
import zlib

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import ethernet as eth  # noqa: E402
from model import registers as reg  # noqa: E402
from model import timebase as tb  # noqa: E402
from model.expected import Expected  # noqa: E402
from model.learning import (EVENT_AGED, EVENT_FULL, EVENT_LEARNED, GUARANTEED,  # noqa: E402
                            decode_event)
from model.runlog import RunLog  # noqa: E402

LATENCY_LIMIT = 16
FULL_KEEP = 0xFFFF
SPEED_NAMES = {tb.SPEED_10G: "10G", tb.SPEED_25G: "25G"}
DEFICIT_MAX = 7
MAX_REPORTED = 25
# Two ways of 1,280 buckets of four entries, and the stash
UNICAST_PLACES = 2 * 1280 * 4 + 8
# Destination and source addresses at the head of every frame
ADDRESS_BYTES = 12
# Bytes of the shortest capture that tshark decodes to an FCS status: addresses, EtherType, FCS
SHORTEST_DECODED = 18


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.reported = 0
        self.groups = {}

    def check(self, group, ok, message=""):
        passed, failed = self.groups.get(group, (0, 0))
        if ok:
            self.passed += 1
            self.groups[group] = (passed + 1, failed)
            return True
        self.failed += 1
        self.groups[group] = (passed, failed + 1)
        if self.reported < MAX_REPORTED:
            print(f"FAIL [{group}] {message}")
        self.reported += 1
        return False


def first_difference(expected, seen):
    for index, (left, right) in enumerate(zip(expected, seen)):
        if left != right:
            return index
    return min(len(expected), len(seen))


# Bytes of a timestamp trailer
TRAILER_BYTES = 12
# Bytes a cut frame must hold to be paired with a copy by its prefix: the addresses, the
# EtherType or tag and the first payload bytes, where the test frames carry their number
CUT_MATCH_BYTES = 24


class FrameMatcher:
    """Matches captures on each egress to the model's copies, in order per ingress and class."""

    def __init__(self, expected, log):
        self.expected = expected
        self.log = log
        self.queues = {}
        for copy in expected.copies:
            self.queues.setdefault(copy.egress, {}).setdefault(
                (copy.ingress, copy.mc_class), []).append(copy)
        self.pointers = {(port, key): 0 for port, keys in self.queues.items() for key in keys}
        self.matched = []
        self.unexpected = []
        self.casualties = []
        self.broken = []
        self.dropped = []
        self.skipped = []

    def render(self, copy, frame):
        timebase = self.expected.timebase(copy.sof_cycle)
        return copy.render(timebase, frame.cycle, frame.lane == 8)

    def fits(self, copy, frame):
        # No egress edit touches the addresses, so a copy that can only match exactly is passed
        # over without rendering it when they differ. Unrendered copies of other ingresses
        # otherwise made the matcher quadratic in the frames of a port.
        if (not copy.loose and not copy.cut_ok and len(copy.body) >= ADDRESS_BYTES
                and frame.data[:ADDRESS_BYTES] != copy.body[:ADDRESS_BYTES]):
            return False
        expected = self.render(copy, frame)
        if frame.data == expected and frame.error == copy.stomp:
            return True
        end = frame.cycle + len(frame.data) // 4 + 8
        # A frame cut before its first payload bytes carries only the addresses, which every
        # copy between the same ports shares, so it is not paired with any copy
        if (copy.cut_ok and (frame.error or frame.broken) and len(frame.data) >= CUT_MATCH_BYTES
                and self.expected.touches_reset({frame.port, copy.ingress}, frame.cycle, end)):
            # A reset may end the frame anywhere, with or without an FCS
            if expected.startswith(frame.data) or expected.startswith(frame.data[:-4]):
                return True
        if copy.loose and frame.error and len(frame.data) >= 4:
            # A code error or reset may replace one byte or cut the frame short
            body = frame.data[:-4]
            if len(body) > len(expected) - 4 or eth.stomp(body) != frame.data:
                return False
            differences = sum(1 for left, right in zip(body, expected) if left != right)
            if differences <= 1:
                return True
            # A frame cut short at its ingress still gets its egress's trailer, right after the
            # bytes that came in
            if copy.trailer and len(body) >= TRAILER_BYTES:
                trailer = expected[-4 - TRAILER_BYTES:-4]
                head = body[:-TRAILER_BYTES]
                differences = sum(1 for left, right in zip(head, expected) if left != right)
                return body[-TRAILER_BYTES:] == trailer and differences <= 1
        return False

    def run(self):
        for frame in self.log.tx:
            if frame.broken:
                # A reset may cut a frame anywhere along its length
                end = frame.cycle + len(frame.data) // 4 + 8
                if (self.expected.in_reset_window(frame.port, frame.cycle)
                        or self.expected.touches_reset({frame.port}, frame.cycle, end)):
                    self.casualties.append(frame)
                else:
                    self.broken.append(frame)
                continue
            found = None
            for key, queue in self.queues.get(frame.port, {}).items():
                pointer = self.pointers[(frame.port, key)]
                for index in range(pointer, len(queue)):
                    if self.fits(queue[index], frame):
                        found = (key, index)
                        break
                    if queue[index].must:
                        break
                if found:
                    found = (key, self.on_cycle(queue, found[1], frame))
                    break
            if not found:
                # Look past required copies too, so one loss does not hide every later match
                for key, queue in self.queues.get(frame.port, {}).items():
                    for index in range(self.pointers[(frame.port, key)], len(queue)):
                        if self.fits(queue[index], frame):
                            found = (key, index)
                            break
                    if found:
                        break
                if found:
                    key, index = found
                    queue = self.queues[frame.port][key]
                    start = self.pointers[(frame.port, key)]
                    self.skipped.extend(copy for copy in queue[start:index] if copy.must)
            if not found:
                end = frame.cycle + len(frame.data) // 4 + 8
                if (self.expected.in_reset_window(frame.port, frame.cycle)
                        or (frame.error
                            and self.expected.touches_reset({frame.port}, frame.cycle, end))):
                    self.casualties.append(frame)
                else:
                    self.unexpected.append(frame)
                continue
            key, index = found
            queue = self.queues[frame.port][key]
            start = self.pointers[(frame.port, key)]
            self.dropped.extend(copy for copy in queue[start:index] if not copy.must)
            self.pointers[(frame.port, key)] = index + 1
            self.matched.append((queue[index], frame))
        self.missing = []
        for port, keys in self.queues.items():
            for key, queue in keys.items():
                for copy in queue[self.pointers[(port, key)]:]:
                    (self.missing if copy.must else self.dropped).append(copy)

    def on_cycle(self, queue, index, frame):
        """Among optional copies that fit a capture equally, up to the next required one, the
        first whose fixed cycle is the capture's. Stomped runts of four bytes or less all leave
        as the same inverted FCS, so without this a capture could be paired with an earlier
        runt whose copy was dropped and be judged against that runt's cycle."""
        if queue[index].must or queue[index].fixed_cycle in (None, frame.cycle):
            return index
        for later in range(index + 1, len(queue)):
            copy = queue[later]
            if copy.must:
                break
            if copy.fixed_cycle == frame.cycle and self.fits(copy, frame):
                return later
        return index

    def closest(self, frame):
        """Best guess at what an unexpected capture was meant to be, for the report."""
        best = (-1, None, b"")
        for copy in self.expected.copies:
            if copy.egress != frame.port:
                continue
            expected = self.render(copy, frame)
            same = first_difference(expected, frame.data)
            if same > best[0]:
                best = (same, copy, expected)
        return best


def tail_taken(frame, speed, phase):
    """Cycle that counts for the fast path's idle rule: the strobe that takes /T/, or the next
    one when /T/ is in lanes 13 to 15. A stomped frame has /E/ ahead of its /T/."""
    position = frame.lane + 8 + len(frame.data) + int(frame.error)
    cycle = strobe_after(frame.cycle, position // 16, speed, phase)
    if position % 16 >= 13:
        cycle = strobe_after(cycle, 1, speed, phase)
    return cycle


def unfix_busy_on_wire(expected, matcher, scenario):
    """Where the model's schedule of buffered copies runs early, it may give a fixed cycle to a
    copy whose egress was not idle. The idle rule is applied here to the copies seen on the
    wire: a copy decided in D loses its fixed cycle when a copy of a frame decided before D
    took its /T/ on the same egress after D - 2, or was still waiting then."""
    phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    tails = {}
    for copy, frame in matcher.matched:
        speed = scenario["pcs"][str(frame.port)]["speed"]
        decided = getattr(copy, "decided", copy.sof_cycle)
        tails.setdefault(frame.port, []).append(
            (decided, tail_taken(frame, speed, phase[frame.port]), copy.frame_id))
    for copy, _ in matcher.matched:
        if copy.fixed_cycle is None:
            continue
        decided = getattr(copy, "fast_decided", None) or copy.decided
        if any(other < decided and tail > decided - 2 and ident != copy.frame_id
               for other, tail, ident in tails.get(copy.egress, ())):
            copy.fixed_cycle = None
            copy.busy_on_wire = True

    # A bad frame's fast-path copy whose egress the wire shows busy at the latest decision
    # cycle its frame may have was read from the buffer instead, and may be dropped there once
    # the frame proves bad
    late = getattr(expected, "late", {})
    for name in ("missing", "skipped"):
        kept = []
        for copy in getattr(matcher, name):
            decided = getattr(copy, "fast_decided", None) or getattr(copy, "decided", None)
            if not (copy.fast and copy.bad and copy.stomp) or decided is None:
                kept.append(copy)
                continue
            latest = (decided + (copy.ingress_speed == tb.SPEED_10G)
                      + late.get(copy.frame_id, 0))
            if any(other < decided and tail > latest - 2 and ident != copy.frame_id
                   for other, tail, ident in tails.get(copy.egress, ())):
                matcher.dropped.append(copy)
            else:
                kept.append(copy)
        setattr(matcher, name, kept)


def check_frames(tally, expected, log, scenario):
    matcher = FrameMatcher(expected, log)
    matcher.run()
    if scenario.get("notes", {}).get("idle_from_wire"):
        unfix_busy_on_wire(expected, matcher, scenario)
    latencies = []
    for copy, frame in matcher.matched:
        tally.check("bytes", True)
        tally.check("preamble", frame.preamble_ok, f"port {frame.port} cycle {frame.cycle}")
        if copy.fixed_cycle is not None:
            tally.check("departure", frame.cycle == copy.fixed_cycle,
                        f"frame {copy.frame_id} {copy.ingress}->{copy.egress}: /S/ taken at "
                        f"{frame.cycle}, expected {copy.fixed_cycle} (SOF {copy.sof_cycle})")
            latency = frame.cycle - copy.sof_cycle
            latencies.append(latency)
            tally.check("latency", latency <= LATENCY_LIMIT,
                        f"frame {copy.frame_id} {copy.ingress}->{copy.egress}: "
                        f"latency {latency} cycles")
        if copy.store_after is not None and copy.ingress < expected.num_ports:
            tally.check("store-and-forward", frame.cycle > copy.store_after,
                        f"frame {copy.frame_id} {copy.ingress}->{copy.egress} left at "
                        f"{frame.cycle} before its end at {copy.store_after}")
    for frame in matcher.unexpected:
        same, copy, wanted = matcher.closest(frame)
        detail = "no candidate"
        if copy is not None:
            detail = (f"nearest frame {copy.frame_id} from port {copy.ingress}, first difference "
                      f"at byte {same}, length {len(frame.data)} vs {len(wanted)}, "
                      f"error {frame.error} vs {copy.stomp}")
        tally.check("bytes", False, f"unexpected or mismatched frame on port {frame.port} at "
                    f"cycle {frame.cycle}: {detail}")
    for copy in matcher.skipped:
        tally.check("order", False, f"frame {copy.frame_id} from port {copy.ingress} to port "
                    f"{copy.egress} missing or out of order")
    for copy in matcher.missing:
        tally.check("delivery", False, f"frame {copy.frame_id} from port {copy.ingress} never "
                    f"left port {copy.egress}")
    for frame in matcher.broken:
        tally.check("framing", False, f"port {frame.port} frame at {frame.cycle} cut or broken "
                    "outside any reset")
    return matcher, latencies


def reset_between(expected, port, first, last):
    """True when the port was stopped or the block reset between two of its frames."""
    starts = [start for window_port, start, _ in expected.port_windows if window_port == port]
    starts += [start for start, _ in expected.block_windows]
    return any(first < start <= last for start in starts)


def check_wire(tally, expected, log):
    deficits = {}
    last_start = {}
    short_gaps = []
    for frame in log.tx:
        if frame.broken:
            continue
        end = frame.cycle + len(frame.data) // 4 + 8
        if frame.error and expected.touches_reset({frame.port}, frame.cycle, end):
            # A frame cut by its own port's reset has no FCS to check
            continue
        body, tail = frame.data[:-4], frame.data[-4:]
        crc = struct.pack("<I", zlib.crc32(body) & 0xFFFFFFFF)
        wanted = bytes(b ^ 0xFF for b in crc) if frame.error else crc
        tally.check("zlib-fcs", tail == wanted, f"port {frame.port} cycle {frame.cycle} FCS "
                    f"{tail.hex()} error {frame.error}")
        # Every gap is at least d + 5, with d the deficit before it. The deficit starts at 0
        # after a stop or reset of the port; the first frame of a port has no gap to check.
        if reset_between(expected, frame.port, last_start.get(frame.port, -1), frame.cycle):
            deficits[frame.port] = 0
        before = deficits.get(frame.port, 0)
        deficit = max(0, before + 12 - frame.gap)
        deficits[frame.port] = deficit
        last_start[frame.port] = frame.cycle
        if frame.gap < 10**4:
            tally.check("gap", frame.gap >= before + 12 - DEFICIT_MAX and deficit <= DEFICIT_MAX,
                        f"port {frame.port} cycle {frame.cycle} gap {frame.gap} bytes, idle "
                        f"deficit {before} before it")
            if frame.gap <= 12 + DEFICIT_MAX:
                short_gaps.append(frame.gap)
    if short_gaps:
        print(f"gaps of 19 bytes or less: {len(short_gaps)}, {min(short_gaps)} to "
              f"{max(short_gaps)} bytes, mean {sum(short_gaps) / len(short_gaps):.2f}")
    for kind, values in log.violations:
        tally.check("protocol", False, f"{kind} violation {' '.join(values)}")


# Prefill factor k of the interface's prefill rule, by ingress and egress speed
PREFILL_FACTOR = {(tb.SPEED_25G, tb.SPEED_25G): 12, (tb.SPEED_25G, tb.SPEED_10G): 10,
                  (tb.SPEED_10G, tb.SPEED_25G): 7, (tb.SPEED_10G, tb.SPEED_10G): 1}
PREFILL_CAP = 448
# Cycles allowed for a waiting copy's grant, and for its first word to reach the framer
READY_GRANT = 32
READY_FRAMER = 8
# Cycles before the copy's own SOF, or the frame ahead if earlier, in which the copy's ingress
# must have sent to no other egress
READY_WINDOW = 3000


def prefill_words(copy, words):
    whole = (copy.ingress_mtu + 31) >> 4
    factor = PREFILL_FACTOR[(copy.ingress_speed, copy.egress_speed)]
    return min(words, whole, ((whole * factor + 15) >> 4) + 8, PREFILL_CAP)


def strobe_after(cycle, count, speed, phase):
    """Cycle of the count-th strobe after the strobe in the given cycle."""
    while count:
        cycle += 1
        count -= tb.pattern_valid(cycle, speed, phase)
    return cycle


def allowed_gaps(end_lane, deficit):
    """Gaps that the second gap rule allows after a /T/ in end_lane, for a frame that is ready.

    A frame read from the buffer may also take lane 8 when the shortest gap puts /S/ in lane 0.
    """
    starts = [start for start in range(8, 72, 8) if start > end_lane
              and start - end_lane >= deficit + 5]
    shortest = starts[0] - end_lane
    if (end_lane + shortest) % 16 == 0:
        return (shortest, shortest + 8)
    return (shortest,)


def alone(sent_from, sent_to, ingress, egress, first, last):
    """True when every copy of the ingress with its SOF from first to last went to egress."""
    def within(cycles):
        return bisect.bisect_right(cycles, last) - bisect.bisect_left(cycles, first)
    return within(sent_from.get(ingress, [])) == within(sent_to.get((ingress, egress), []))


def check_ready_gaps(tally, expected, log, matcher, scenario):
    """Gaps before copies that must be ready in the egress when the frame ahead ends.

    Readiness is not seen at the pins, so this takes only copies read from the buffer that
    the model knows to be whole in the egress FIFO in time. A copy read from the buffer is
    read at no less than the egress line rate and starts with its prefill in the FIFO, so its
    transfer has ended by its /T/ less the time to send that prefill. The next copy is granted
    once that transfer has ended and the copy is whole at its ingress, and is then read whole.
    Only copies whose ingress sent to no other egress for a while count, since a copy whose
    ingress also reads for other egresses may find no free stream.
    """
    tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    changed = {command[3] for command in scenario["commands"]
               if command[0] in ("speed", "speedgap")}
    copies = {id(frame): copy for copy, frame in matcher.matched}
    matcher.ready_checked = []
    # SOF cycles of the copies of each ingress, in all and per egress, sorted for bisection
    sent_from = {}
    sent_to = {}
    for copy in expected.copies:
        sent_from.setdefault(copy.ingress, []).append(copy.sof_cycle)
        sent_to.setdefault((copy.ingress, copy.egress), []).append(copy.sof_cycle)
    for cycles in list(sent_from.values()) + list(sent_to.values()):
        cycles.sort()
    deficits = {}
    previous = {}
    # Latest cycle by which the transfer of the frame sent last on each egress has ended
    transferred = {}
    for frame in log.tx:
        ahead = previous.get(frame.port)
        previous[frame.port] = frame
        if ahead is None or reset_between(expected, frame.port, ahead.cycle, frame.cycle):
            deficits[frame.port] = 0
            transferred.pop(frame.port, None)
        before = deficits.get(frame.port, 0)
        if not frame.broken:
            deficits[frame.port] = max(0, before + 12 - frame.gap)
        copy = copies.get(id(frame))
        if copy is None or frame.broken or frame.port in changed or copy.ingress in changed:
            transferred.pop(frame.port, None)
            continue
        speed = copy.egress_speed
        rate = tb.bytes_per_cycle(speed)
        end_position = frame.lane + 8 + len(frame.data)
        end_cycle = strobe_after(frame.cycle, end_position // 16, speed, tx_phase[frame.port])
        words = -(-(len(frame.data) + 16) // 16)
        read = words * 16 / rate
        arrived = log.rx_end.get(copy.frame_id)
        buffered = (copy.fixed_cycle is None and not getattr(copy, "busy_on_wire", False)
                    and copy.ingress < expected.num_ports
                    and not (copy.loose or copy.cut_ok or frame.error) and arrived is not None)
        ahead_end = transferred.get(frame.port)
        ready = None
        if buffered and ahead is not None and ahead_end is not None and alone(
                sent_from, sent_to, copy.ingress, frame.port,
                min(copy.sof_cycle, ahead.cycle) - READY_WINDOW, frame.cycle):
            ready = max(ahead_end, arrived + READY_GRANT) + READY_GRANT + read
        # Bound on this frame's own transfer end, for the frame after it
        own = end_cycle
        if buffered:
            own = end_cycle - prefill_words(copy, words) * 16 / rate
            if ready is not None:
                own = min(own, ready)
        transferred[frame.port] = own

        ahead_copy = copies.get(id(ahead))
        if (ready is None or ahead_copy is None or ahead.error or ahead.broken
                or ready + READY_FRAMER > frame.cycle - frame.gap / rate):
            continue
        ahead_position = ahead.lane + 8 + len(ahead.data)
        ahead_end_cycle = strobe_after(ahead.cycle, ahead_position // 16, speed,
                                       tx_phase[frame.port])
        if ready + READY_FRAMER > ahead_end_cycle:
            continue
        allowed = allowed_gaps(ahead_position % 16, before)
        starts = [(ahead_position + gap) % 16 for gap in allowed]
        matcher.ready_checked.append((copy, frame, allowed, starts))
        tally.check("gap-ready", frame.gap in allowed,
                    f"port {frame.port} cycle {frame.cycle}: gap {frame.gap} bytes after a /T/ "
                    f"in lane {ahead_position % 16} with deficit {before}, allowed {allowed} for "
                    f"frame {copy.frame_id}, whole at its ingress since cycle {arrived}")


def check_cpu(tally, expected, log):
    queues = {}
    for copy in expected.cpu_copies:
        queues.setdefault((copy.ingress, copy.mc_class), []).append(copy)
    pointers = {key: 0 for key in queues}
    delivered = 0
    events = []
    starts = [start for start, _ in log.resets[1:]]
    for beats in log.cpu_frames():
        first = beats[0][1]
        # A frame without tlast was cut by the block reset that follows it, or the run ended
        if not beats[-1][3]:
            tally.check("cpu-cut", any(start > beats[-1][0] for start in starts),
                        f"CPU stream frame from cycle {beats[0][0]} has no tlast and no block "
                        f"reset cut it")
            continue
        # Every beat is full but the last of a frame, whose bytes sit in the low lanes;
        # an event is one full beat
        keeps = [keep for _, _, keep, _ in beats]
        last_keep = keeps[-1]
        whole = last_keep == FULL_KEEP if len(beats) == 1 else last_keep & (last_keep + 1) == 0
        tally.check("cpu-keep", all(keep == FULL_KEEP for keep in keeps[:-1]) and whole
                    and last_keep != 0,
                    f"CPU stream beats from cycle {beats[0][0]} with tkeep "
                    f"{' '.join(f'{keep:04x}' for keep in keeps[:4])}..{last_keep:04x}")
        if len(beats) == 1 and first >> 127:
            events.append((beats[0][0], first))
            continue
        data = b""
        for _, tdata, keep, _ in beats[1:]:
            raw = tdata.to_bytes(16, "little")
            data += bytes(raw[lane] for lane in range(16) if (keep >> lane) & 1)
        found = None
        for key, queue in queues.items():
            for index in range(pointers[key], len(queue)):
                copy = queue[index]
                header = copy.header(expected.timebase(copy.sof_cycle))
                if copy.body == data and header == first:
                    found = (key, index)
                    break
                if copy.must:
                    break
            if found:
                break
        if not found:
            tally.check("cpu", False, f"CPU frame at cycle {beats[0][0]} unexpected: header "
                        f"{first:032x}, {len(data)} bytes")
            continue
        pointers[found[0]] = found[1] + 1
        delivered += 1
        tally.check("cpu", True)
    for key, queue in queues.items():
        for copy in queue[pointers[key]:]:
            if copy.must:
                tally.check("cpu", False, f"frame {copy.frame_id} from port {copy.ingress} never "
                            "reached the CPU")
    check_events(tally, expected, events)
    return delivered


def check_events(tally, expected, events):
    """Event messages on m_axis against the model's, as a multiset since their order is free."""
    waiting = {}
    for event in expected.events:
        waiting.setdefault(event.key(), []).append(event)
    held = 0
    for cycle, value in events:
        fields, stray = decode_event(value)
        tally.check("cpu-event", stray == 0, f"event at cycle {cycle} has bits set outside its "
                    f"fields: {value:032x}")
        if not waiting.get(fields):
            tally.check("cpu-event", False, f"event at cycle {cycle} not expected: kind "
                        f"{fields[0]} VID {fields[1]} MAC {fields[2].hex(':')} port {fields[3]} "
                        f"old port {fields[4]}")
            continue
        waiting[fields].pop(0)
        tally.check("cpu-event", True)
        # No insert may fail while the table holds fewer entries than always fit
        if fields[0] == EVENT_FULL:
            tally.check("table-full", held + expected.switch.learning.inserted >= GUARANTEED,
                        f"table full at cycle {cycle} with {held} learned entries")
        held += {EVENT_LEARNED: 1, EVENT_AGED: -1}.get(fields[0], 0)
    for remaining in waiting.values():
        for event in remaining:
            if event.must:
                tally.check("cpu-event", False, f"event never reached the CPU: {event}")


def check_learn_fill(tally, expected, log, scenario):
    """Every lossy learn request ended learned, table-full or in a drop counter."""
    if not scenario.get("notes", {}).get("learn_fill"):
        return
    counters = {address: data for _, _, address, data, _ in log.reads
                if address in (reg.SA_DROPS, reg.LEARN_DROPS, reg.EVENT_DROPS)}
    if len(counters) != 3:
        tally.check("learn-fill", False, "drop counters not read")
        return
    kinds = [decode_event(beats[0][1])[0][0] for beats in log.cpu_frames()
             if len(beats) == 1 and beats[0][1] >> 127]
    learned = kinds.count(EVENT_LEARNED)
    full = kinds.count(EVENT_FULL)
    dropped = counters[reg.SA_DROPS] + counters[reg.LEARN_DROPS]
    requests = expected.switch.learning.lossy_requests
    print(f"learn requests {requests}: {learned} learned, {full} table full, "
          f"{counters[reg.SA_DROPS]} lookups not served, {counters[reg.LEARN_DROPS]} learn "
          f"requests dropped, {counters[reg.EVENT_DROPS]} events dropped")
    tally.check("learn-fill", counters[reg.EVENT_DROPS] == 0, "events dropped, so the "
                "outcomes cannot be counted")
    tally.check("learn-fill", learned + full + dropped == requests, f"{learned} learned, {full} "
                f"full and {dropped} dropped for {requests} requests")
    tally.check("learn-fill", learned <= UNICAST_PLACES, f"{learned} entries learned, more than "
                f"the table's {UNICAST_PLACES} places")
    # Requests that reach a table with no place left must end as table full
    beyond = requests - dropped - UNICAST_PLACES
    tally.check("learn-fill", beyond > 0, f"{dropped} requests dropped, so the "
                f"{requests - dropped} left cannot fill the table's {UNICAST_PLACES} places")
    tally.check("learn-fill", full >= beyond, f"{full} table-full events where at least {beyond} "
                "requests found no place")


def check_bus(tally, expected, log, scenario):
    for issue, address, data, response, value, mask, expected_response in expected.read_checks:
        group = "register" if mask or expected_response else "register-resp"
        tally.check(group, response == expected_response and (data & mask) == (value & mask),
                    f"read {address:04x} at cycle {issue}: {data:08x} resp {response}, expected "
                    f"{value:08x} mask {mask:08x} resp {expected_response}")
    for issue, done, address, data, response in log.writes:
        wanted = reg.RESP_OKAY if reg.mapped(address, expected.num_ports) else reg.RESP_SLVERR
        tally.check("register", response == wanted, f"write {address:04x} at {issue} resp "
                    f"{response}")
    # A case may judge the status of some table commands itself (an insert that may not fit)
    own_status = set(scenario.get("notes", {}).get("table_status_own", ()))
    table_polls = 0
    for issue, done, address, data, response, matched in log.polls:
        tally.check("poll", matched == 1, f"poll of {address:04x} from {issue} gave up, last "
                    f"{data:08x}")
        if address == reg.TBL_STATUS:
            table_polls += 1
        if address == reg.TBL_STATUS and matched and table_polls - 1 not in own_status:
            wanted, _ = expected.table_result(issue)
            wanted = reg.TBL_OK if wanted is None else wanted
            tally.check("table", (data >> 2) & 7 == wanted, f"table command status "
                        f"{(data >> 2) & 7}, expected {wanted}, poll from cycle {issue}")
    for ident in list(expected.frames) + list(expected.injects):
        tally.check("stimulus", ident in log.rx or ident in log.injects,
                    f"frame {ident} was never sent by the testbench")


def check_time(tally, expected, log):
    """1PPS output against the model, and every time-base write placed in its cycle."""
    for address in expected.time.missing:
        tally.check("time", False, f"write of {address:04x} has no handshake cycle in the log")
    if not expected.time.pps_used:
        return
    last = log.end if log.end is not None else (log.timeout or 0)
    wanted = expected.time.pps_pulses(last)
    seen = []
    rise = None
    for cycle, level in log.pps_out:
        if level and rise is None:
            rise = cycle
        elif not level and rise is not None:
            seen.append((rise, cycle - 1))
            rise = None
    if rise is not None:
        seen.append((rise, last))
    for pulse in wanted:
        tally.check("pps-out", pulse in seen, f"pps_out pulse {pulse[0]}..{pulse[1]} expected, "
                    f"seen {seen[:4]}")
    for pulse in seen:
        if pulse not in wanted:
            tally.check("pps-out", False, f"pps_out high {pulse[0]}..{pulse[1]} unexpected")


COUNTED_ERRORS = {"fcs": "drop_fcs", "runt": "drop_runt", "code": "drop_code",
                  "oversize": "drop_oversize"}


def counter_name(offset):
    """Name of the counter at an offset of a port's block, None for one the model lacks."""
    return reg.COUNTERS[offset // 8] if offset // 8 < len(reg.COUNTERS) else None


def check_counters(tally, expected, log, scenario):
    """Counters read after the traffic: RX counts from the model, TX counts from the wire."""
    reads = [read for read in log.reads if reg.CNT_BASE <= read[2] < reg.CNT_BASE + 0x4000]
    # Reads made while traffic still runs are judged by their case against a window
    reads = reads[scenario.get("notes", {}).get("live_counter_reads", 0):]
    admissions = {}
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        if high[2] == low[2] + 4 and counter_name(offset) == "drop_admission":
            admissions[port] = low[3] | (high[3] << 32)
    for low, high in zip(reads[0::2], reads[1::2]):
        issue, _, address, low_value, _ = low
        if high[2] != address + 4:
            tally.check("counter", False, f"counter read pair broken at {address:04x}")
            continue
        port, offset = divmod(address - reg.CNT_BASE, reg.CNT_STRIDE)
        name = counter_name(offset)
        value = low_value | (high[3] << 32)
        wanted = None
        if name == "rx_frames" or name in COUNTED_ERRORS.values():
            wanted = 0
            for ident, (rx_port, sof, _) in log.rx.items():
                if rx_port != port or log.rx_end.get(ident, issue) >= issue:
                    continue
                if expected.results.get(ident, {}).get("ignored"):
                    continue
                error = expected.results.get(ident, {}).get("error")
                if name == "rx_frames" or COUNTED_ERRORS.get(error) == name:
                    wanted += 1
        elif name == "decision_stomp":
            stomps = [expected.results.get(ident, {}).get("decision_stomps", 0)
                      for ident, (rx_port, _, _) in log.rx.items()
                      if rx_port == port and log.rx_end.get(ident, issue) < issue]
            # A frame whose stomps the model leaves open is judged by its case
            wanted = None if None in stomps else sum(stomps)
        elif name == "speed_hold":
            ended = [expected.results.get(ident, {}) for ident, (rx_port, _, _) in log.rx.items()
                     if rx_port == port and log.rx_end.get(ident, issue) < issue]
            wanted = sum(result.get("speed_holds", 0) for result in ended)
            maybe = sum(result.get("speed_holds_maybe", 0) for result in ended)
            fewer, more = getattr(expected, "speed_hold_range", {}).get(port, (0, 0))
            more += maybe
            if fewer or more:
                tally.check("counter", wanted - fewer <= value <= wanted + more,
                            f"port {port} {name} reads {value}, expected {wanted - fewer} to "
                            f"{wanted + more}")
                continue
        elif name == "drop_cpu_limit":
            # Once the CPU has read everything, each CPU copy of the port's frames reached
            # it, was dropped at the limit, or went with a frame that failed admission,
            # which only a read of that counter bounds. Before that, copies may still wait.
            offered = sum(1 for copy in expected.cpu_copies if copy.ingress == port
                          and log.rx_end.get(copy.frame_id, issue) < issue)
            delivered = sum(1 for beats in log.cpu_frames() if len(beats) > 1
                            and beats[-1][0] < issue and (beats[0][1] >> 8) & 0x3F == port)
            lost = offered - delivered
            drained = scenario.get("notes", {}).get("cpu_drained_before_counters")
            if port not in admissions or not drained:
                tally.check("counter", value <= lost, f"port {port} drop_cpu_limit reads "
                            f"{value}, more than the {lost} CPU copies lost")
                continue
            tally.check("counter", lost - admissions[port] <= value <= lost, f"port {port} "
                        f"drop_cpu_limit reads {value}, {lost} CPU copies lost and "
                        f"{admissions[port]} frames failed admission")
            continue
        elif name in ("tx_frames", "tx_stomped") and port == expected.num_ports:
            # The CPU port counts the frames delivered on m_axis, none of them stomped
            wanted = 0 if name == "tx_stomped" else sum(
                1 for beats in log.cpu_frames() if len(beats) > 1 and beats[-1][0] < issue)
        elif name in ("tx_frames", "tx_stomped"):
            wanted = sum(1 for frame in log.tx if frame.port == port and frame.cycle < issue
                         and (name == "tx_frames" or frame.error))
        if wanted is None:
            continue
        tally.check("counter", value == wanted, f"port {port} {name} reads {value}, expected "
                    f"{wanted}")


def check_speed_holds(tally, expected, log):
    """CNT_SPEED_HOLD of each ingress against the fast-path copies the model holds for a speed
    change."""
    if not hasattr(expected, "speed_holds"):
        return
    reads = [read for read in log.reads if reg.CNT_BASE <= read[2] < reg.CNT_BASE + 0x4000]
    for low, high in zip(reads[0::2], reads[1::2]):
        port, offset = divmod(low[2] - reg.CNT_BASE, reg.CNT_STRIDE)
        if high[2] != low[2] + 4 or reg.COUNTERS[offset // 8] != "speed_hold":
            continue
        value = low[3] | (high[3] << 32)
        wanted = expected.speed_holds.get(port, 0)
        maybe = getattr(expected, "speed_holds_maybe", {}).get(port, 0)
        fewer, more = getattr(expected, "speed_hold_range", {}).get(port, (0, 0))
        more += maybe
        tally.check("counter", wanted - fewer <= value <= wanted + more,
                    f"port {port} speed_hold reads {value}, expected {wanted - fewer}"
                    + (f" to {wanted + more}" if fewer or more else ""))


def check_sweep(tally, expected, log, matcher, scenario):
    """Every phase of the egress strobes at SOF, per speed, lane and size, on the model's cycle."""
    sweep = scenario.get("notes", {}).get("phase_sweep")
    if not sweep:
        return
    tx_phase = {int(port): pcs["tx_phase"] for port, pcs in scenario["pcs"].items()}
    # The sweep places its frames by absolute cycle, after the set-up has ended
    first_sof = min((cycle for _, cycle, _ in log.rx.values()), default=0)
    last_write = max((done for _, done, _, _, _ in log.writes), default=0)
    tally.check("phase-sweep", last_write < first_sof, f"set-up writes until cycle {last_write}, "
                f"after the first SOF at {first_sof}")
    phases = {}
    worst = {}
    counted = {}
    for copy in expected.copies:
        counted.setdefault((copy.ingress_speed, 8 if copy.sof_lane8 else 0), [0, 0])[1] += 1
    for copy, frame in matcher.matched:
        if copy.fixed_cycle is None or frame.cycle != copy.fixed_cycle:
            continue
        size = len(expected.frames[copy.frame_id]["data"]) // 2
        lane = 8 if copy.sof_lane8 else 0
        phase = (copy.sof_cycle + tx_phase[copy.egress]) % tb.PATTERN_PERIOD
        phases.setdefault((copy.ingress_speed, lane, size), set()).add(phase)
        key = (copy.ingress_speed, lane)
        counted[key][0] += 1
        latency = frame.cycle - copy.sof_cycle
        if latency > worst.get(key, (-1,))[0]:
            worst[key] = (latency, copy.frame_id, size)
    speeds = sorted({copy.ingress_speed for copy in expected.copies})
    for speed in speeds:
        for lane in sweep["lanes"]:
            for size in sweep["sizes"]:
                seen = phases.get((speed, lane, size), set())
                missing = sorted(set(range(tb.PATTERN_PERIOD)) - seen)
                tally.check("phase-sweep", not missing, f"{SPEED_NAMES[speed]} lane {lane} "
                            f"{size} bytes: no departure on the model's cycle at phases "
                            f"{missing}")
            if (speed, lane) in worst:
                latency, frame_id, size = worst[(speed, lane)]
                on_time, total = counted[(speed, lane)]
                print(f"worst latency {SPEED_NAMES[speed]} to {SPEED_NAMES[speed]}, lane {lane}: "
                      f"{latency} cycles (frame {frame_id}, {size} bytes), over the {on_time} of "
                      f"{total} copies that left whole on the model's cycle")


def write_pcap(path, frames):
    with open(path, "wb") as handle:
        handle.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 1))
        for index, frame in enumerate(frames):
            handle.write(struct.pack("<IIII", index, frame.cycle % 1000000, len(frame.data),
                                     len(frame.data)))
            handle.write(frame.data)


def check_tshark(tally, matcher, folder):
    frames = [frame for _, frame in matcher.matched]
    if not frames:
        return
    path = os.path.join(folder, "egress.pcap")
    write_pcap(path, frames)
    # A timestamp trailer behind a short message over Ethernet can pass for an F5 trailer, whose
    # dissector then takes the FCS and leaves no FCS status
    command = ["tshark", "--disable-protocol", "f5ethtrailer",
               "-r", path, "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE",
               "-o", "udp.check_checksum:TRUE", "-T", "fields", "-E", "separator=;",
               "-e", "frame.number", "-e", "eth.fcs.status", "-e", "udp.checksum.status",
               "-e", "ptp.v2.correction.ns", "-e", "ptp.v2.correction.subns",
               "-e", "ptp.v2.messagetype"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    except (OSError, subprocess.TimeoutExpired) as error:
        tally.check("tshark", False, f"tshark did not run: {error}")
        return
    rows = [line.split(";") for line in result.stdout.splitlines() if line.strip()]
    tally.check("tshark", result.returncode == 0 and len(rows) == len(frames),
                f"tshark exit {result.returncode}, {len(rows)} rows for {len(frames)} frames: "
                f"{result.stderr[:200]}")
    for row, (copy, frame) in zip(rows, matcher.matched):
        if len(row) < 6:
            tally.check("tshark", False, f"short tshark row {row}")
            continue
        fcs_status = row[1]
        end = frame.cycle + len(frame.data) // 4 + 8
        if frame.error and matcher.expected.touches_reset({frame.port}, frame.cycle, end):
            # A frame cut short by its egress's stop ends with /E/ wherever the stop fell, so
            # its last four bytes are no FCS, as in the zlib check
            continue
        if frame.error and len(frame.data) < SHORTEST_DECODED:
            # A stomped fragment of a frame cut at its ingress has no EtherType for tshark to
            # take an FCS status from. The zlib check above still checks its inverted FCS.
            continue
        tally.check("tshark-fcs", fcs_status == ("0" if frame.error else "1"),
                    f"frame {copy.frame_id} on port {frame.port}: eth.fcs.status {fcs_status}")
        if frame.error:
            continue
        parsed = eth.Parsed(frame.data)
        if parsed.udp_offset is not None:
            stored = struct.unpack_from(">H", frame.data, parsed.udp_offset + 6)[0]
            if stored:
                tally.check("tshark-udp", row[2] == "1", f"frame {copy.frame_id} on port "
                            f"{frame.port}: udp.checksum.status {row[2]!r}")
        if row[3] and parsed.ptp_offset is not None:
            field = parsed.ptp_offset + 8
            value = struct.unpack_from(">q", frame.data, field)[0]
            decoded = int(row[3])
            tally.check("tshark-ptp", decoded == value >> 16,
                        f"frame {copy.frame_id}: correctionField ns {decoded} vs {value >> 16}")


def check_udp(tally, matcher):
    for copy, frame in matcher.matched:
        if frame.error:
            continue
        parsed = eth.Parsed(frame.data)
        if parsed.udp_offset is None:
            continue
        stored = struct.unpack_from(">H", frame.data, parsed.udp_offset + 6)[0]
        if stored == 0:
            continue
        computed = eth.udp_checksum_full(frame.data)
        tally.check("udp", computed == stored or {computed, stored} == {0, 0xFFFF},
                    f"frame {copy.frame_id} port {frame.port}: UDP checksum {stored:04x}, "
                    f"computed {computed:04x}")


def case_checks(name):
    """Extra checks that a case module defines as check(tally, expected, log, matcher, scenario)."""
    cases = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
    if not os.path.exists(os.path.join(cases, name + ".py")):
        return None
    if cases not in sys.path:
        sys.path.insert(0, cases)
    return getattr(importlib.import_module(name), "check", None)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--name", default=None)
    args = parser.parse_args()

    with open(os.path.join(args.folder, "scenario.json")) as handle:
        scenario = json.load(handle)
    name = args.name or scenario["name"]
    tally = Tally()
    log_path = os.path.join(args.folder, "tb_log.txt")
    if not os.path.exists(log_path):
        tally.check("run", False, "no testbench log")
        print(f"{name}: {tally.passed} passed, {tally.failed} failed")
        return 1
    log = RunLog(log_path)
    tally.check("run", log.end is not None and log.timeout is None,
                f"run did not finish (timeout at {log.timeout})")
    tally.check("run", not log.unparsed, f"unparsed log lines {log.unparsed[:3]}")

    expected = Expected(scenario, log)
    for reason in expected.ambiguities:
        tally.check("model", False, f"no single expected outcome: {reason}")
    check_bus(tally, expected, log, scenario)
    check_time(tally, expected, log)
    matcher, latencies = check_frames(tally, expected, log, scenario)
    check_wire(tally, expected, log)
    check_ready_gaps(tally, expected, log, matcher, scenario)
    check_udp(tally, matcher)
    check_tshark(tally, matcher, args.folder)
    check_sweep(tally, expected, log, matcher, scenario)
    check_learn_fill(tally, expected, log, scenario)
    cpu_delivered = check_cpu(tally, expected, log)
    check_counters(tally, expected, log, scenario)
    check_speed_holds(tally, expected, log)
    extra = case_checks(scenario["name"])
    if extra is not None:
        extra(tally, expected, log, matcher, scenario)

    limits = scenario.get("notes", {})
    musts = sum(1 for copy in expected.copies if copy.must)
    offered = len(expected.copies)
    delivered = len(matcher.matched)
    print(f"egress copies: {delivered} delivered of {offered} expected ({musts} required), "
          f"{len(matcher.dropped)} dropped where allowed, {len(matcher.casualties)} cut by resets")
    print(f"CPU copies: {cpu_delivered} delivered of {len(expected.cpu_copies)}")
    if latencies:
        print(f"fixed-latency copies: {len(latencies)}, latency {min(latencies)}..{max(latencies)} "
              f"cycles (limit {LATENCY_LIMIT})")
    if "delivered_fraction" in limits and offered:
        fraction = delivered / offered
        print(f"delivered fraction {fraction:.4f} against {limits['delivered_fraction']}")
        tally.check("throughput", fraction >= limits["delivered_fraction"],
                    f"delivered fraction {fraction:.4f} below {limits['delivered_fraction']}")
    for group, (passed, failed) in sorted(tally.groups.items()):
        print(f"  {group:18s} {passed:7d} passed {failed:5d} failed")
    print(f"{name}: {tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 and tally.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
