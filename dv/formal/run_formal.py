#!/usr/bin/env python3
"""Runs every task of the proof files and prints one line per property."""

import argparse
import concurrent.futures
import json
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SWITCH = "dv/formal/tg_switch.sby"
STORED = "dv/formal/tg_switch_stored.sby"
ARBITER = "dv/formal/tg_arbiter.sby"
SPEED = "dv/formal/tg_switch_speed.sby"
INDUCTION = "dv/formal/tg_switch_induction.sby"
BUFFERED = "dv/formal/tg_switch_buffered.sby"
SWEPT = "dv/formal/tg_switch_swept.sby"
KNOWN_ISSUES = os.path.join(ROOT, "dv", "known_issues.txt")

# Task, proof file, what it shows, and whether it must hold or must fail.
# A reach task keeps one assertion that names a case, and its failure within
# the depth shows that the case happens there. An attempt is a task that has
# not succeeded within the limits, run only when named. The longest tasks
# come first, so that they start first.
PROPERTIES = (
    ("whole_stored", STORED,
     "every granted frame leaves whole (every port at 25G and store-and-forward)", "hold"),
    ("whole", SWITCH, "every granted frame leaves whole", "hold"),
    ("underrun", SWITCH, "a cut-through frame never underruns its egress", "hold"),
    ("underrun_buffered", BUFFERED,
     "a copy cut through from the buffer on its prefill never underruns its egress "
     "(steps 45 to 57, one 10G frame)", "hold"),
    ("underrun_buffered_early", BUFFERED,
     "a copy cut through from the buffer on its prefill never underruns its egress "
     "(steps 0 to 44, one 10G frame)", "hold"),
    ("underrun_speed", SPEED,
     "a cut-through frame never underruns its egress, with speed committed at any cycle",
     "hold"),
    ("order_swept_late", SWEPT,
     "order holds per ingress, egress and class (frames start after the free-list sweep, "
     "steps 27 to 29)", "hold"),
    ("whole_swept", SWEPT,
     "every granted frame leaves whole (frames start after the free-list sweep)", "hold"),
    ("pages_swept", SWEPT,
     "every page returns to the free list exactly once and none leaks (frames start after "
     "the free-list sweep)", "hold"),
    ("order_swept", SWEPT,
     "order holds per ingress, egress and class (frames start after the free-list sweep)",
     "hold"),
    ("underrun_swept", SWEPT,
     "a cut-through frame never underruns its egress (frames start after the free-list "
     "sweep)", "hold"),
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
    ("round_cpu", ARBITER,
     "an aged CPU copy waits for at most the specification's bound of claims by other "
     "ingresses (arbiter alone)", "hold"),
    ("reach_stored_end", STORED,
     "a copy read from the buffer leaves to its end (every port at 25G and store-and-forward)",
     "reach"),
    ("reach_handover_stored", STORED,
     "an egress granted behind an ending copy is handed over at its release (every port at "
     "25G and store-and-forward)", "reach"),
    ("reach_buffered", BUFFERED,
     "a copy read from the buffer launches on its prefill, before its end (from step 50)",
     "reach"),
    ("reach_stored", SWITCH, "a copy read from the buffer reaches an egress", "reach"),
    ("reach_second", SWITCH, "a second frame of one ingress and class reaches an egress",
     "reach"),
    ("reach_cut_end", SWITCH, "a cut-through copy leaves to its end", "reach"),
    ("reach_quiet", SWITCH, "an ingress goes quiet after using pages", "reach"),
    ("reach_full", SWITCH, "a frame is refused because earlier frames hold the pages it needs",
     "reach"),
    ("reach_handover_switch", SWITCH,
     "an egress granted behind an ending copy is handed over at its release", "reach"),
    ("reach_handover_swept", SWEPT,
     "an egress granted behind an ending copy is handed over at its release (frames start "
     "after the free-list sweep)", "reach"),
    ("reach_passes", ARBITER,
     "a ready reservation's egress goes to other ingresses three times (arbiter alone)", "reach"),
    ("pages_pdr", INDUCTION, "page life without a depth limit, by PDR", "attempt"),
    ("order_pdr", INDUCTION, "order without a depth limit, by PDR", "attempt"),
    ("pages_induction", INDUCTION,
     "page life without a depth limit, by induction with the strengthening", "attempt"),
    ("order_induction", INDUCTION,
     "order of two marked frames without a depth limit, by induction", "attempt"),
    ("reach_claims", ARBITER,
     "an aged CPU copy waits while two other ingresses claim the CPU egress (arbiter alone)",
     "reach"),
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
    "tg_formal_top.il": "",
    "tg_formal_stored.il": "-G ALL_25G=1 -G ALL_STORE_AND_FORWARD=1",
    "tg_formal_speed.il": "-G FREE_SPEED=1",
    "tg_formal_marks.il": "-G MARKS=1",
    "tg_formal_buffered.il": ("-G ACTIVE_PORTS=1 -G EGRESS_PORTS=2 -G FRAME_LIMIT=1 "
                              "-G ALL_10G=1 -G ALL_CUT_THROUGH=1 -G MTU_LIMIT=160 "
                              "-G FIXED_RX_PHASE=1 -G EGRESS_NEVER_IDLE=1"),
    "tg_formal_swept.il": "-G START_AFTER_SWEEP=1",
}
# Models that each proof file reads
PROOF_MODELS = {
    SWITCH: ("tg_formal_top.il",),
    STORED: ("tg_formal_stored.il",),
    SPEED: ("tg_formal_speed.il",),
    INDUCTION: ("tg_formal_top.il", "tg_formal_marks.il"),
    BUFFERED: ("tg_formal_buffered.il",),
    SWEPT: ("tg_formal_swept.il",),
}


def known_failures():
    """Tasks listed as known issues (formal/<task>)."""
    names = set()
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES) as handle:
            for line in handle:
                words = line.split()
                if words and words[0].startswith("formal/"):
                    names.add(words[0][len("formal/"):])
    return names


def run_group(command, log, timeout, cpu_limit=None, usage=None):
    """Runs a command in its own process group, which a time-out ends whole.
    A CPU limit applies to each process of the group, so it ends a solver that
    runs too long whatever the load of the machine. The CPU seconds, wall
    seconds and peak memory of the command and the children it waited for go
    into usage."""
    def limit():
        if cpu_limit:
            resource.setrlimit(resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 5))

    start = time.monotonic()
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=handle,
                                       stderr=subprocess.STDOUT, start_new_session=True,
                                       preexec_fn=limit)
        except FileNotFoundError:
            return None
        # Polled with wait4 instead of Popen.wait, which keeps no resource use
        code = "timeout"
        while time.monotonic() - start < timeout:
            pid, status, rusage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                process.returncode = code
                break
            time.sleep(0.5)
        else:
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, rusage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
        if usage is not None:
            usage["cpu"] = rusage.ru_utime + rusage.ru_stime
            usage["wall"] = time.monotonic() - start
            usage["memory"] = rusage.ru_maxrss / 1024
        return code


def build_model(name, timeout):
    parameters = MODELS[name]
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


def solver_out_of_time(log):
    """Whether a step of the task was ended by the CPU limit (SIGXCPU, or
    SIGKILL at the hard limit)."""
    with open(log, errors="replace") as handle:
        return re.search(r"returncode=-(24|9)\)", handle.read()) is not None


def run_task(task, sby_file, build, timeout, cpu_limit):
    folder = os.path.join(build, task)
    shutil.rmtree(folder, ignore_errors=True)
    log = os.path.join(build, task + ".log")
    usage = {}
    code = run_group(["sby", "-f", sby_file, "-d", folder, task], log, timeout, cpu_limit,
                     usage)
    if code is None:
        return "error", "sby not found", log, usage
    if code == "timeout":
        return "timeout", f"wall limit of {timeout} s", log, usage
    if solver_out_of_time(log):
        return "timeout", f"solver CPU limit of {cpu_limit} s", log, usage
    status = "error"
    status_file = os.path.join(folder, "status")
    if os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
            status = words[0].lower() if words else "error"
    if code != 0 and status == "pass":
        status = "error"
    return status, failure_detail(log, folder), log, usage


def log_tail(log, lines=15):
    """The last lines of a task's log, so that a failure in CI shows its cause."""
    try:
        with open(log, errors="replace") as handle:
            return handle.readlines()[-lines:]
    except OSError:
        return []


def verdict(kind, mode, depth, status, detail):
    """Result text of one task and whether it counts as proved, bounded,
    reached or failed. A time-out, an error or an unknown answer fails."""
    if kind.startswith("reach"):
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
    parser.add_argument("--timeout", type=int,
                        help="seconds of wall time per task, three CPU limits by default")
    parser.add_argument("--cpu-limit", type=int, default=900,
                        help="seconds of CPU time per solver process")
    parser.add_argument("tasks", nargs="*", help="tasks to run, all by default")
    args = parser.parse_args()
    if args.timeout is None:
        args.timeout = 3 * args.cpu_limit

    os.makedirs(args.build, exist_ok=True)
    chosen = [entry for entry in PROPERTIES
              if entry[0] in args.tasks or (not args.tasks and "attempt" not in entry[3])]
    options = {entry: task_options(entry[1], entry[0]) for entry in chosen}

    # The arbiter tasks read their own sources and start at once, while the
    # switch models are built beside them
    futures = {}
    failed_models = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for entry in chosen:
            if entry[1] not in PROOF_MODELS:
                futures[entry] = pool.submit(run_task, entry[0], entry[1], args.build,
                                             args.timeout, args.cpu_limit)
        needed = sorted({name for entry in chosen for name in PROOF_MODELS.get(entry[1], ())})
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(needed) or 1) as builder:
            models = {name: builder.submit(build_model, name, args.timeout) for name in needed}
        for name, future in models.items():
            built, log = future.result()
            if not built:
                failed_models[name] = os.path.relpath(log, ROOT)
                print(f"formal: the model {name} did not build (log {failed_models[name]})")
        for entry in chosen:
            if entry[1] in PROOF_MODELS and not any(name in failed_models
                                                    for name in PROOF_MODELS[entry[1]]):
                futures[entry] = pool.submit(run_task, entry[0], entry[1], args.build,
                                             args.timeout, args.cpu_limit)

    counts = {"proved": 0, "bounded": 0, "reached": 0, "failed": 0, "known": 0}
    known = known_failures()
    for entry in chosen:
        task, _, text, kind = entry
        if entry not in futures:
            print(f"formal/{task}: failed (no model): {text}")
            counts["failed"] += 1
            continue
        status, detail, log, usage = futures[entry].result()
        mode, depth = options[entry]
        result, count = verdict(kind, mode, depth, status, detail)
        # Only a counterexample, or a case not reached, can be a known issue,
        # never a time-out or error
        reach = kind.startswith("reach")
        listed = (status == "fail" and not reach) or (status == "pass" and reach)
        if count == "failed" and listed and task in known:
            result, count = "known issue, " + result, "known"
        counts[count] += 1
        spent = (f"{usage['cpu']:.0f} s CPU, {usage['wall']:.0f} s wall, "
                 f"{usage['memory']:.0f} MB, " if usage else "")
        print(f"formal/{task}: {result}: {text} ({spent}log {os.path.relpath(log, ROOT)})")
        if count == "failed" and status not in ("pass", "fail"):
            for line in log_tail(log):
                print(f"  {line.rstrip()}")

    print(f"formal: {counts['proved']} proved, {counts['bounded']} bounded, "
          f"{counts['reached']} reached, {counts['failed']} failed, "
          f"{counts['known']} failed as known issues")
    passed = counts["proved"] + counts["bounded"] + counts["reached"] + counts["known"]
    return 0 if counts["failed"] == 0 and passed == len(chosen) else 1


if __name__ == "__main__":
    sys.exit(main())
