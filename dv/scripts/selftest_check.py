#!/usr/bin/env python3
"""Self-test of the top-level checker: a recorded run moved by one cycle must fail."""

import argparse
import contextlib
import io
import json
import os
import random
import shutil
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from check_top import FrameMatcher, Tally, check_cpu  # noqa: E402
from model import timebase as tb  # noqa: E402
from model.expected import Expected  # noqa: E402
from model.runlog import RunLog  # noqa: E402

# Log line kind and the field holding its cycle, for each way of moving the run
SHIFTS = {
    "time origin +1": ("reset", 2, 1),
    "time origin -1": ("reset", 2, -1),
    "ingress SOF +1": ("rx", 3, 1),
    "departure +1": ("tx", 2, 1),
}


def categories(expected, log):
    """Matched copies whose bytes hold a time of day, a residence time, and CPU headers."""
    matcher = FrameMatcher(expected, log)
    matcher.run()
    trailer = sum(1 for copy, _ in matcher.matched if copy.trailer)
    corrected = sum(1 for copy, _ in matcher.matched if copy.ptp and copy.ptp_ok)
    with contextlib.redirect_stdout(io.StringIO()):
        cpu = check_cpu(Tally(), expected, log)
    return {"trailer": trailer, "correction": corrected, "cpu header": cpu}


def evaluate(folder):
    with open(os.path.join(folder, "scenario.json")) as handle:
        scenario = json.load(handle)
    log = RunLog(os.path.join(folder, "tb_log.txt"))
    return categories(Expected(scenario, log), log)


def shifted(source, target, kind, field, amount):
    with open(os.path.join(source, "tb_log.txt")) as handle:
        lines = handle.read().splitlines()
    moved = []
    for line in lines:
        fields = line.split()
        if fields and fields[0] == kind:
            fields[field] = str(int(fields[field]) + amount)
            line = " ".join(fields)
        moved.append(line)
    os.makedirs(target, exist_ok=True)
    shutil.copy(os.path.join(source, "scenario.json"), target)
    with open(os.path.join(target, "tb_log.txt"), "w") as handle:
        handle.write("\n".join(moved) + "\n")


# A shift must break every copy of the categories that depend on it
DEPENDS = {
    "time origin +1": ("trailer", "cpu header"),
    "time origin -1": ("trailer", "cpu header"),
    "ingress SOF +1": ("trailer", "correction", "cpu header"),
    "departure +1": ("correction",),
}


def stepped_time(origin, last, writes):
    """Time of day and free-running time of every cycle, one cycle after the other."""
    increment = (tb.INCR_NS_RESET << 32) | tb.INCR_FRAC_RESET
    tod = free = 0
    times = {origin: (0, 0)}
    pending = {write + tb.UPDATE_DELAY: (kind, value) for write, kind, value in writes}
    for cycle in range(origin + 1, last + 1):
        kind, value = pending.get(cycle, (None, None))
        if kind == "increment":
            increment = value
        tod += increment
        free += increment
        if kind == "step" and value[1] < tb.NS_PER_SEC:
            tod = (value[0] * tb.NS_PER_SEC + value[1]) << 32
        elif kind == "adjust" and abs(value) < tb.NS_PER_SEC:
            tod += value << 32
        times[cycle] = (tod, free)
    return times


def quiet(kind, value):
    """A step, or an adjust backwards, that takes effect starts no second."""
    if kind == "step":
        return value[1] < tb.NS_PER_SEC
    return kind == "adjust" and -tb.NS_PER_SEC < value < 0


def check_time_model(check, seed=1):
    """The time-base model against a cycle-by-cycle count of the same writes."""
    rng = random.Random(seed)
    origin = 18
    writes = []
    cycle = origin
    for _ in range(40):
        cycle += rng.randrange(3, 400)
        kind = rng.choice(("step", "adjust", "increment"))
        if kind == "step":
            value = (rng.randrange(1 << 40), rng.choice((0, 999_999_000, 1_000_000_000,
                                                        rng.randrange(tb.NS_PER_SEC))))
        elif kind == "adjust":
            value = rng.choice((-1, 1)) * rng.choice((5, 2000, 999_999_999, 1_000_000_000))
        else:
            value = (rng.randrange(2, 6) << 32) | rng.randrange(1 << 32)
        writes.append((cycle, kind, value))
    last = cycle + 200
    model = tb.TimeBase(origin)
    for write, kind, value in writes:
        if kind == "step":
            model.step(write, *value)
        elif kind == "adjust":
            model.adjust(write, value)
        else:
            model.set_increment(write, value)
    times = stepped_time(origin, last, writes)
    wrong = [cycle for cycle in range(origin, last + 1)
             if (model.raw(cycle), model.raw_free(cycle)) != times[cycle]]
    check(not wrong, f"time-base model differs from the count in cycles {wrong[:5]}")
    starts = [cycle for cycle in range(origin + 1, last + 1)
              if times[cycle][0] // tb.SECOND == times[cycle - 1][0] // tb.SECOND + 1
              and not any(write + tb.UPDATE_DELAY == cycle and quiet(kind, value)
                          for write, kind, value in writes)]
    found = model.second_starts(origin + 1, last)
    check(found == starts and len(starts) > 1, f"second starts {found[:5]} against "
          f"{starts[:5]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="run folder of a top-level case with its tb_log.txt")
    args = parser.parse_args()
    passed = failed = 0

    def check(ok, message):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {message}")

    check_time_model(check)
    if not os.path.exists(os.path.join(args.folder, "tb_log.txt")):
        check(False, f"no recorded run in {args.folder}")
        print(f"checker-selftest: {passed} passed, {failed} failed")
        return 1
    original = evaluate(args.folder)
    print(f"recorded run: {original}")
    for name, count in original.items():
        check(count > 0, f"the recorded run has no matched copy with a {name}, so the shift "
              "cannot be tested")
    with tempfile.TemporaryDirectory() as scratch:
        for name, (kind, field, amount) in SHIFTS.items():
            target = os.path.join(scratch, name.replace(" ", "_"))
            shifted(args.folder, target, kind, field, amount)
            result = evaluate(target)
            print(f"{name}: {result}")
            for category in DEPENDS[name]:
                check(result[category] == 0, f"{name}: {result[category]} copies with a "
                      f"{category} still match")
    print(f"checker-selftest: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
