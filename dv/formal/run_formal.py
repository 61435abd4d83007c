#!/usr/bin/env python3
"""Runs every task of the proof files and prints one line per property."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Task, proof file, what it shows, and whether it must hold or must fail.
# A reach task keeps one assertion that names a case, and its failure within
# the depth shows that the case happens there.
PROPERTIES = (
    ("pages", "dv/formal/tg_switch.sby",
     "every page returns to the free list exactly once and none leaks", "hold"),
    ("exclusive", "dv/formal/tg_switch.sby",
     "no egress takes two sources in a cycle", "hold"),
    ("whole", "dv/formal/tg_switch.sby",
     "every granted frame leaves whole", "hold"),
    ("order", "dv/formal/tg_switch.sby",
     "order holds per ingress, egress and class", "hold"),
    ("underrun", "dv/formal/tg_switch.sby",
     "a cut-through frame never underruns its egress", "hold"),
    ("round", "dv/formal/tg_arbiter.sby",
     "a queue head is granted within the specification's bound of rounds", "hold"),
    ("reach_stored", "dv/formal/tg_switch.sby",
     "a copy read from the buffer reaches an egress", "reach"),
    ("reach_second", "dv/formal/tg_switch.sby",
     "a second frame of one ingress and class reaches an egress", "reach"),
    ("reach_cut_end", "dv/formal/tg_switch.sby",
     "a cut-through copy leaves to its end", "reach"),
    ("reach_quiet", "dv/formal/tg_switch.sby",
     "an ingress goes quiet after using pages", "reach"),
)


def task_options(sby_file, task):
    """Mode and depth of one task, from the [options] section."""
    mode, depth = None, None
    section = None
    with open(os.path.join(ROOT, sby_file)) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
                continue
            if section != "[options]" or not line or line.startswith("#"):
                continue
            tasks, _, setting = line.rpartition(":") if ":" in line else ("", "", line)
            if tasks and task not in tasks.split():
                continue
            words = setting.split()
            if words[0] == "mode":
                mode = words[1]
            elif words[0] == "depth":
                depth = int(words[1])
    return mode, depth


# The harness of tg_switch.sby is read and narrowed once, here, and each of
# its tasks reads the result
MODEL_SCRIPT = ("read_slang -f dv/formal/tg_formal.f --top tg_formal_top; "
                "prep -top tg_formal_top; flatten; opt_mem; opt -full; opt_mem; opt_clean; "
                "write_rtlil {model}")
MODEL_PATH = os.path.join("build", "formal", "model", "tg_formal_top.il")


def build_model(timeout):
    model = os.path.join(ROOT, MODEL_PATH)
    os.makedirs(os.path.dirname(model), exist_ok=True)
    if os.path.exists(model):
        os.remove(model)
    log = model.replace(".il", ".log")
    command = ["yosys", "-q", "-l", log, "-p", MODEL_SCRIPT.format(model=model)]
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.DEVNULL,
                                stderr=subprocess.STDOUT, timeout=timeout)
    except (subprocess.TimeoutExpired, FileNotFoundError):
        return False
    return result.returncode == 0 and os.path.exists(model)


def run_task(task, sby_file, build, timeout):
    folder = os.path.join(build, task)
    shutil.rmtree(folder, ignore_errors=True)
    log = os.path.join(build, task + ".log")
    command = ["sby", "-f", sby_file, "-d", folder, task]
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", None, log
    except FileNotFoundError:
        return "error", "sby not found", log
    status_file = os.path.join(folder, "status")
    status = "error"
    if os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
            status = words[0].lower() if words else "error"
    detail = None
    with open(log) as handle:
        for line in handle:
            match = re.search(r"failed assertion (\S+) .* step (\d+)", line)
            if match:
                detail = f"{match.group(1).split('.')[-1]} at step {match.group(2)}"
            # Without a replayed trace only the miter output is named, so it
            # is looked up in the witness map of the model
            match = re.search(r"Output (\d+) of miter .* asserted in frame (\d+)", line)
            if match and detail is None:
                detail = f"assertion {match.group(1)} at step {match.group(2)}"
                try:
                    with open(os.path.join(folder, "model", "design_aiger.ywa")) as handle_map:
                        name = json.load(handle_map)["asserts"][int(match.group(1))][0]
                    detail = f"{name.lstrip(chr(92))} at step {match.group(2)}"
                except (OSError, KeyError, IndexError, ValueError):
                    pass
    if result.returncode != 0 and status == "pass":
        status = "error"
    return status, detail, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per task")
    parser.add_argument("tasks", nargs="*", help="tasks to run, all by default")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    chosen = [entry for entry in PROPERTIES if not args.tasks or entry[0] in args.tasks]
    model_ok = True
    if any(entry[1].endswith("tg_switch.sby") for entry in chosen):
        model_ok = build_model(args.timeout)
        if not model_ok:
            print(f"formal: the harness model did not build (log {MODEL_PATH.replace('.il', '.log')})")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for entry in chosen:
            if entry[1].endswith("tg_switch.sby") and not model_ok:
                continue
            futures[entry] = pool.submit(run_task, entry[0], entry[1], args.build, args.timeout)

    proved = bounded = reached = failed = 0
    for entry in chosen:
        task, sby_file, text, kind = entry
        if entry not in futures:
            print(f"formal/{task}: failed (no model): {text}")
            failed += 1
            continue
        status, detail, log = futures[entry].result()
        mode, depth = task_options(sby_file, task)
        if kind == "reach":
            if status == "fail":
                result = "reached" + (f" ({detail})" if detail else "")
                reached += 1
            elif status == "pass":
                result = f"failed (not reached within depth {depth})"
                failed += 1
            else:
                result = f"failed ({status})"
                failed += 1
        elif status == "pass" and mode == "prove":
            result = "proved"
            proved += 1
        elif status == "pass" and mode == "bmc" and depth:
            result = f"bounded to depth {depth}"
            bounded += 1
        elif status == "fail":
            result = "failed" + (f" ({detail})" if detail else "")
            failed += 1
        else:
            result = f"failed ({status}" + (f", {detail}" if detail else "") + ")"
            failed += 1
        print(f"formal/{task}: {result}: {text} (log {os.path.relpath(log, ROOT)})")

    print(f"formal: {proved} proved, {bounded} bounded, {reached} reached, {failed} failed")
    return 0 if failed == 0 and proved + bounded + reached == len(chosen) else 1


if __name__ == "__main__":
    sys.exit(main())
