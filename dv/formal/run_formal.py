#!/usr/bin/env python3
"""Runs every task of the proof files and prints one line per property."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SWITCH = "dv/formal/tg_switch.sby"
STORED = "dv/formal/tg_switch_stored.sby"
ARBITER = "dv/formal/tg_arbiter.sby"
KNOWN_ISSUES = os.path.join(ROOT, "dv", "known_issues.txt")

# Task, proof file, what it shows, and whether it must hold or must fail.
# A reach task keeps one assertion that names a case, and its failure within
# the depth shows that the case happens there. The longest tasks come first,
# so that they start first.
PROPERTIES = (
    ("whole_stored", STORED,
     "every granted frame leaves whole (every port at 25G and store-and-forward)", "hold"),
    ("whole", SWITCH, "every granted frame leaves whole", "hold"),
    ("underrun", SWITCH, "a cut-through frame never underruns its egress", "hold"),
    ("order", SWITCH, "order holds per ingress, egress and class", "hold"),
    ("pages", SWITCH,
     "every page returns to the free list exactly once and none leaks", "hold"),
    ("env", SWITCH,
     "the buffer managers keep the rules that the arbiter proofs assume", "hold"),
    ("exclusive", ARBITER, "no egress takes two sources in a cycle (arbiter alone)", "hold"),
    ("round", ARBITER,
     "a waiting copy's ingress starts at most the specification's bound of watches "
     "(arbiter alone)", "hold"),
    ("round_egress", ARBITER,
     "a reserved copy's egress goes to other ingresses at most the specification's "
     "bound of times (arbiter alone)", "hold"),
    ("reach_stored_end", STORED,
     "a copy read from the buffer leaves to its end (every port at 25G and store-and-forward)",
     "reach"),
    ("reach_stored", SWITCH, "a copy read from the buffer reaches an egress", "reach"),
    ("reach_second", SWITCH, "a second frame of one ingress and class reaches an egress",
     "reach"),
    ("reach_cut_end", SWITCH, "a cut-through copy leaves to its end", "reach"),
    ("reach_quiet", SWITCH, "an ingress goes quiet after using pages", "reach"),
    ("reach_passes", ARBITER,
     "a ready reservation's egress goes to other ingresses three times (arbiter alone)", "reach"),
    ("reach_handover", ARBITER,
     "an egress granted behind an ending copy is handed over at its release (arbiter alone)",
     "reach"),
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


# The harness of each switch proof file is read and narrowed once, here, and
# each of its tasks reads the result
MODEL_SCRIPT = ("read_slang -f dv/formal/tg_formal.f --top tg_formal_top {parameters}; "
                "prep -top tg_formal_top; flatten; opt_mem; opt -full; opt_mem; opt_clean; "
                "write_rtlil {model}")
# The proof files name their models in this folder
MODEL_FOLDER = os.path.join("build", "formal", "model")
MODELS = {
    SWITCH: ("tg_formal_top.il", ""),
    STORED: ("tg_formal_stored.il", "-G ALL_25G=1 -G ALL_STORE_AND_FORWARD=1"),
}


def known_failures():
    """Tasks whose counterexample is a listed known issue (formal/<task>)."""
    names = set()
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES) as handle:
            for line in handle:
                words = line.split()
                if words and words[0].startswith("formal/"):
                    names.add(words[0][len("formal/"):])
    return names


def run_group(command, log, timeout):
    """Runs a command in its own process group, which a time-out ends whole."""
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=handle,
                                       stderr=subprocess.STDOUT, start_new_session=True)
        except FileNotFoundError:
            return None
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"


def build_model(sby_file, timeout):
    name, parameters = MODELS[sby_file]
    model = os.path.join(ROOT, MODEL_FOLDER, name)
    os.makedirs(os.path.dirname(model), exist_ok=True)
    if os.path.exists(model):
        os.remove(model)
    log = model[:-3] + ".log"
    script = MODEL_SCRIPT.format(parameters=parameters, model=model)
    code = run_group(["yosys", "-q", "-p", script], log, timeout)
    return code == 0 and os.path.exists(model), log


def failure_detail(log, folder):
    detail = None
    with open(log, errors="replace") as handle:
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
    return detail


def run_task(task, sby_file, build, timeout):
    folder = os.path.join(build, task)
    shutil.rmtree(folder, ignore_errors=True)
    log = os.path.join(build, task + ".log")
    code = run_group(["sby", "-f", sby_file, "-d", folder, task], log, timeout)
    if code is None:
        return "error", "sby not found", log
    if code == "timeout":
        return "timeout", None, log
    status = "error"
    status_file = os.path.join(folder, "status")
    if os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
            status = words[0].lower() if words else "error"
    if code != 0 and status == "pass":
        status = "error"
    return status, failure_detail(log, folder), log


def verdict(kind, mode, depth, status, detail):
    """Result text of one task and whether it counts as proved, bounded,
    reached or failed. A time-out, an error or an unknown answer fails."""
    if kind == "reach":
        if status == "fail":
            return "reached" + (f" ({detail})" if detail else ""), "reached"
        if status == "pass":
            return f"failed (not reached within depth {depth})", "failed"
        return f"failed ({status})", "failed"
    if status == "pass" and mode == "prove":
        return "proved", "proved"
    if status == "pass" and mode == "bmc" and depth:
        return f"bounded to depth {depth}", "bounded"
    if status == "fail":
        return "failed" + (f" ({detail})" if detail else ""), "failed"
    return f"failed ({status}" + (f", {detail}" if detail else "") + ")", "failed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per task")
    parser.add_argument("tasks", nargs="*", help="tasks to run, all by default")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    chosen = [entry for entry in PROPERTIES if not args.tasks or entry[0] in args.tasks]
    options = {entry: task_options(entry[1], entry[0]) for entry in chosen}

    # The arbiter tasks read their own sources and start at once, while the
    # switch models are built beside them
    futures = {}
    failed_models = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for entry in chosen:
            if entry[1] not in MODELS:
                futures[entry] = pool.submit(run_task, entry[0], entry[1], args.build,
                                             args.timeout)
        needed = sorted({entry[1] for entry in chosen if entry[1] in MODELS})
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(needed) or 1) as builder:
            models = {sby_file: builder.submit(build_model, sby_file, args.timeout)
                      for sby_file in needed}
        for sby_file, future in models.items():
            built, log = future.result()
            if not built:
                failed_models[sby_file] = os.path.relpath(log, ROOT)
                print(f"formal: the model of {sby_file} did not build (log {failed_models[sby_file]})")
        for entry in chosen:
            if entry[1] in MODELS and entry[1] not in failed_models:
                futures[entry] = pool.submit(run_task, entry[0], entry[1], args.build,
                                             args.timeout)

    counts = {"proved": 0, "bounded": 0, "reached": 0, "failed": 0, "known": 0}
    known = known_failures()
    for entry in chosen:
        task, _, text, kind = entry
        if entry not in futures:
            print(f"formal/{task}: failed (no model): {text}")
            counts["failed"] += 1
            continue
        status, detail, log = futures[entry].result()
        mode, depth = options[entry]
        result, count = verdict(kind, mode, depth, status, detail)
        # Only a counterexample can be a known issue, never a time-out or error
        if count == "failed" and status == "fail" and kind == "hold" and task in known:
            result, count = "known issue, " + result, "known"
        counts[count] += 1
        print(f"formal/{task}: {result}: {text} (log {os.path.relpath(log, ROOT)})")

    print(f"formal: {counts['proved']} proved, {counts['bounded']} bounded, "
          f"{counts['reached']} reached, {counts['failed']} failed, "
          f"{counts['known']} failed as known issues")
    passed = counts["proved"] + counts["bounded"] + counts["reached"] + counts["known"]
    return 0 if counts["failed"] == 0 and passed == len(chosen) else 1


if __name__ == "__main__":
    sys.exit(main())
