#!/usr/bin/env python3
"""Runs one top-level case on a synthesized netlist and checks it as run_top.py does."""

import argparse
import importlib
import os
import subprocess
import sys

sys.dont_write_bytecode = True

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests", "cases"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--files", required=True,
                        help="simulator arguments that give the netlist, cell and RAM models")
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-cycles", type=int, default=400_000)
    parser.add_argument("--timeout", type=int, default=3000, help="seconds of simulation")
    args = parser.parse_args()

    # The simulator's command line comes from the tool settings
    template = os.environ.get("TG_GATE_SIM")
    if not template:
        print("TG_GATE_SIM is not set, so the gate-level run cannot start")
        print(f"{args.case}: 0 passed, 1 failed")
        return 1

    case = importlib.import_module(args.case)
    stimulus = case.build(args.seed)
    folder = os.path.abspath(os.path.join(args.build, args.case))
    stimulus.save(folder)
    for name in ("tb_log.txt", "egress.pcap"):
        if os.path.exists(os.path.join(folder, name)):
            os.remove(os.path.join(folder, name))

    files = f"{args.files} -f dv/tb/tg_tb.f"
    command = template.format(files=files, top="tg_tb_top", seed=args.seed).split()
    command += [f"+stimulus={os.path.join(folder, 'stimulus.txt')}",
                f"+log={os.path.join(folder, 'tb_log.txt')}", f"+seed={args.seed}",
                f"+max_cycles={max(args.max_cycles, stimulus.notes.get('max_cycles', 0))}"]
    # A simulator that stops with an error or runs out of time fails the case, whatever the
    # checker makes of the log it left
    faults = []
    try:
        with open(os.path.join(folder, "sim.log"), "w") as log:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
        if result.returncode != 0:
            faults.append(f"simulation exited with {result.returncode}, see {folder}/sim.log")
    except subprocess.TimeoutExpired:
        faults.append(f"simulation ran past {args.timeout} s")

    check = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "scripts", "check_top.py"),
                            folder, "--name", args.case], capture_output=True, text=True)
    lines = check.stdout.strip().splitlines()
    if not (lines and lines[-1].startswith(f"{args.case}: ")):
        print(check.stdout, end="")
        print(check.stderr[-2000:], end="")
        print("\n".join(faults + [f"{args.case}: 0 passed, {1 + len(faults)} failed"]))
        return 1
    if not faults:
        print(check.stdout, end="")
        return check.returncode
    counts = lines[-1].split(": ", 1)[1].split(", ")
    lines[-1] = f"{args.case}: {counts[0]}, {int(counts[1].split()[0]) + len(faults)} failed"
    print("\n".join(lines[:-1] + faults + lines[-1:]))
    return 1


if __name__ == "__main__":
    sys.exit(main())
