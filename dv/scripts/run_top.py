#!/usr/bin/env python3
"""Generates, builds, runs and checks one top-level case."""

import argparse
import fcntl
import hashlib
import importlib
import os
import re
import resource
import signal
import subprocess
import sys
import time

sys.dont_write_bytecode = True

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests", "cases"))

CASES = ("unicast_e2e", "bad_fcs_stomp", "untag_pad", "multicast_split", "speed_up_store",
         "congestion_order", "cpu_path", "register_reset", "permutation_full", "uniform_random",
         "ptp_timestamp", "reset_traffic", "early_group_10g", "untag_trailer", "fault_priority",
         "bypass_during_read", "diverted_order", "multicast_idle_busy", "learn_flood_order",
         "aliased_groups_10g", "two_slow_egresses",
         "multicast_10g_25g", "cut_25g_to_10g_and_admission",
         "timebase_events", "latency_sweep", "learning_aging", "cpu_port",
         "learning_table_full", "timebase_reset")

# Settings across their range, corner cases, tables to capacity and resets
CASES += ("bad_fcs_late_copies", "mtu_range", "jumbo_trailer_full_buffer",
          "cpu_limit_edge", "table_capacity",
          "egress_settings", "tx_commit_stored",
          "group_rewrite_inflight", "reset_first_access",
          "overload_random", "head_wait_directed", "buffered_cut_prefill",
          "reset_queued_copies", "speed_cut_modes",
          "vlan_settings", "group_rewrite_collide")

# Egress, PTP and time path
CASES += ("ptp_general", "port_disable_rx", "bad_fcs_fast_phases", "ptp_sync_rate",
          "gap_ready", "launch_deficit_10g", "gap_ready_ptp", "launch_deficit_25g",
          "tx_commit_boundary")
# Fast path at its edges, multicast across speeds, the learn rate and receive settings
CASES += ("fastpath_streams_busy", "idle_egress_edge", "multicast_mixed_speed",
          "learning_rate", "rx_commit_boundary", "cpu_egress_load", "reserved_head_busy",
          "fastpath_collide", "fastpath_meets_queued", "fastpath_queued_other_class")
# PTP at 25G egresses, runts at every strobe phase and transmit settings at departure
CASES += ("runt_phases_25g", "runt_rx_phases_25g", "runt_rx_phases_25g_b", "runt_rx_phases_25g_c",
          "runt_rx_phases_25g_d", "ptp_sync_lane0_25g", "ptp_stored_udp_25g", "tx_commit_sweep",
          "tx_commit_comp", "tx_settings_short_runt", "tx_settings_speed_change",
          "tx_settings_runt_sweep")
# One queue at line rate
CASES += ("burst_rate",)
# A port stop under chained reads, and at every phase of a handover and a full egress FIFO
CASES += ("chain_port_stop", "stop_egress_phases")
# Port speed committed while a stored copy waits for its read
CASES += ("ingress_speed_up_read", "ingress_speed_up_during_read", "egress_speed_up_chain",
          "egress_speed_up_read", "egress_speed_up_fast")
# Port speed committed at every cycle of a copy's life, under traffic
CASES += ("speed_sweep_ingress", "speed_sweep_egress")
# A jumbo copy whose 10G egress is raised to 25G before its /S/, beside two other
# streams and a full bypass
CASES += ("raised_prefill_jumbo",)
# Sustained load at line rate and the service bound at the pins
CASES += ("permutation_sustained", "permutation_long_25g", "permutation_10g",
          "permutation_mixed", "uniform_random_sustained", "head_wait_round")
# Port stops at every phase of a handover, a chained read and a full egress FIFO
CASES += ("stop_handover", "stop_chain", "stop_fifo_full")
# Stops of the CPU port while copies to it arrive
CASES += ("cpu_stop_drops",)
# Requests that meet on one register or table
CASES += ("table_status_edge", "device_id_departure", "pps_capture_reads",
          "forward_ctrl_decisions")
# Service of copies to the CPU egress while the CPU takes at its stated rate
CASES += ("cpu_service_bound",)
# Stops of the CPU port with copies for it queued, granted and in its FIFO
CASES += ("cpu_egress_stop",)
# Transmit settings committed across a speed change of the same egress
CASES += ("tx_settings_speed_sweep",)
# Copies to the CPU beside loaded line egresses
CASES += ("cpu_bound_mixed",)
# Speed committed at either side across the life of jumbo copies
CASES += ("speed_jumbo_sweep",)
# Two COMMITs around a fast-path decision
CASES += ("fast_path_speed_commit",)
# Stops of an egress while a fast-path copy to it is held for a speed rise
CASES += ("stop_speed_hold",)
CASES += ("hold_bad_frames",)
# Table, settings, counter and time-base requests at random times under random traffic
CASES += ("meet_random",)
# Random traffic under random speed commits, stops and soft resets, then a clean phase
CASES += ("chaos_speed_stop",)
# A 10G ingress stopped at every phase of its fast-path copy's words
CASES += ("stop_ingress_cut_10g",)
# Argument registers written while each kind of table command is busy
CASES += ("table_writeback_busy",)
# Stops of a port before the decision of a frame that its VLAN would drop
CASES += ("rx_stop_vlan_count",)
# Stops of the CPU port while an inject header waits for buffer room
CASES += ("cpu_inject_stop_wait",)
# Aging ticks that fall due while a flush of the unicast table runs
CASES += ("aging_sweep_busy",)
# PTP correction and speed committed at an egress while copies queue for it
CASES += ("ptp_commit_queued",)
# Legal inputs on which bound checkers once fired: pulses restarted or rewritten, oversize
# frames, a stalled CPU at its page limit and a stopped time base
CASES += ("pps_pulse_restart", "oversize_random", "cpu_limit_order", "timebase_frozen")
# Runts decided after the next frame's header, ports stopped before a decision, and injects
# longer than the CPU port's MTU
CASES += ("runt_late_decision", "runt_late_decision_idle", "stop_before_decision",
          "inject_beyond_cpu_mtu")
# A frame that ends before its decision, followed closely by a frame to another egress
CASES += ("runt_next_decision",)
# A /S/ inside a frame, in either lane, also one that ends the frame before its decision
CASES += ("start_inside_frame", "start_inside_runt")
# A frame of exactly its MTU into the last pages that the MTU reserves
CASES += ("mtu_frame_last_pages",)
# Frames injected longer than the CPU port's MTU, to egresses of both speeds
CASES += ("inject_over_cpu_mtu", "inject_jumbo_reset_mtu")
# A multicast frame behind a queued unicast copy of its ingress to the same egress
CASES += ("fastpath_queued_unicast_first",)
# Back-to-back jumbo frames from one ingress to one idle egress
CASES += ("jumbo_back_to_back",)
# Short frames that end before their port stops and are decided while it is stopped
CASES += ("stop_after_end",)
# Every table operation on every table code, the ones that do not fit it included
CASES += ("tbl_cmd_wrong_table",)
# Runts of 1 to 20 bytes, each followed on its port by a frame after the shortest gaps
CASES += ("runt_close_follow",)
# The block reset's release, cycle by cycle at every interface, after resets in mid-traffic
CASES += ("reset_release_cycle",)
# Broadcasts of a cut-through port stopped from their decision cycle to three cycles after it
CASES += ("stop_after_fast_decision",)
# Ingress stops across the decision of each frame shape, at both speeds and in both modes
CASES += ("stop_decision_sweep",)
# Runs of frames that each last one receive word or two, each followed by good frames
CASES += ("rx_one_word_runs",)
# A frame to an idle egress behind a fast-path frame and a runt or cut frame of its ingress
CASES += ("fastpath_after_runt",)
# Good frames among storms of frames that last one or two receive words, at the shortest gaps
CASES += ("short_frame_storm",)


# Build size and measured seconds of each case, which set the order in which make
# starts them. A case not yet in the table takes its size from the port count
# that its source gives new_case() or build(), 8 if it gives none, and
# DEFAULT_SECONDS, which puts a new case ahead of most short ones.
TIMES = os.path.join(ROOT, "dv", "tests", "case_times.tsv")
DEFAULT_SECONDS = 240
CASE_SIZE = (re.compile(r"new_case\([^,()]+,\s*(\d+)\s*,"), re.compile(r"def build\(seed, ports=(\d+)\b"))


def case_times(path=TIMES):
    """{case: (ports, seconds)} from the table of measured times."""
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 3 and fields[0] != "case" and not line.startswith("#"):
                    times[fields[0]] = (int(fields[1]), float(fields[2]))
    return times


def build_size(case, times=None):
    times = case_times() if times is None else times
    if case in times:
        return times[case][0]
    path = os.path.join(ROOT, "dv", "tests", "cases", case + ".py")
    with open(path) as handle:
        text = handle.read()
    for pattern in CASE_SIZE:
        found = pattern.search(text)
        if found:
            return int(found.group(1))
    return 8


def ordered(cases=None):
    """Cases of the 32-port build first, as they wait for the longest build, then
    every case by its recorded time, longest first."""
    times = case_times()
    cases = CASES if cases is None else cases
    return sorted(cases, key=lambda case: (build_size(case, times) != 32,
                                           -times.get(case, (0, DEFAULT_SECONDS))[1]))


def write_case_times(runs, path=TIMES):
    """Rewrite the table from the times.txt that each case's last run left in runs/."""
    times = case_times(path)
    for case in CASES:
        record = os.path.join(runs, case, "times.txt")
        if not os.path.exists(record):
            continue
        with open(record) as handle:
            fields = dict(line.split() for line in handle if line.strip())
        seconds = sum(float(value) for step, value in fields.items() if step != "ports")
        times[case] = (int(fields["ports"]), seconds)
    with open(path, "w") as handle:
        handle.write("# CPU seconds of each top-level case's last run (generation, simulation\n"
                     "# and checker), written by make case-times; it sets the order in which\n"
                     "# make starts the cases\n")
        handle.write("case\tports\tseconds\n")
        for case in sorted(times, key=lambda name: -times[name][1]):
            if case in CASES:
                handle.write(f"{case}\t{times[case][0]}\t{times[case][1]:.0f}\n")


def long_cases():
    """Cases with a long form (a build_long() beside build()), which make test-long runs."""
    found = []
    for case in CASES:
        with open(os.path.join(ROOT, "dv", "tests", "cases", case + ".py")) as handle:
            if "def build_long(" in handle.read():
                found.append(case)
    return found


def source_digest(root, file_list):
    """Digest of every testbench and RTL source, so a stale build is never reused."""
    digest = hashlib.sha256()
    for folder in ("rtl", os.path.join("dv", "tb")):
        for path, _, names in sorted(os.walk(os.path.join(root, folder), followlinks=True)):
            for name in sorted(names):
                full = os.path.join(path, name)
                digest.update(full.encode())
                with open(full, "rb") as handle:
                    digest.update(handle.read())
    digest.update(file_list.encode())
    digest.update(os.environ.get("TG_DV_VERILATOR_ARGS", "").encode())
    return digest.hexdigest()


def build(ports, build_root, force, root):
    file_list = os.path.join("rtl", f"tg_switch_{ports}.f")
    if not os.path.exists(os.path.join(root, file_list)):
        print(f"missing RTL file list {file_list}")
        return None
    folder = os.path.join(build_root, f"obj_{ports}")
    binary = os.path.join(folder, "tg_tb")
    stamp = os.path.join(folder, "source.sha256")
    # The C++ is compiled in four times as many pieces as there are jobs, so that
    # the pieces stay small and the jobs finish together
    jobs = max(1, int(os.environ.get("TG_DV_BUILD_JOBS", "2")))
    command = ["verilator", "--main", "--exe", "--timing", "--assert", "-j", "2",
               "--output-groups", str(4 * jobs),
               "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
               # Many small C++ files at -O1: the 32-port model otherwise spends hours in
               # the compiler on one file
               "--output-split", "20000", "--output-split-cfuncs", "2000",
               # Every run also writes coverage.dat into its folder for make coverage
               "--coverage-line", "--coverage-user",
               "--top-module", "tg_tb_top", "-f", file_list, "-f", "rtl/tg_chk.f",
               "-f", "dv/tb/tg_tb.f",
               "-Mdir", folder, "-o", "tg_tb"]
    command += os.environ.get("TG_DV_VERILATOR_ARGS", "").split()
    digest = source_digest(root, file_list + " ".join(command))
    os.makedirs(folder, exist_ok=True)
    # Cases run side by side: the first one of a size builds, the others wait on
    # the lock and then find the build current
    with open(os.path.join(folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        # The compile is a step of its own after the verilator process has ended, because
        # that process holds most of the build's memory and
        # would otherwise keep it through the whole compile
        compile_command = ["make", "-C", folder, "-f", "Vtg_tb_top.mk", "-j", str(jobs),
                           "OPT_FAST=-O1"]
        return build_locked([command, compile_command], folder, binary, stamp, digest, force,
                            root, file_list)


def build_locked(commands, folder, binary, stamp, digest, force, root, file_list):
    if not force and os.path.exists(binary) and os.path.exists(stamp):
        with open(stamp) as handle:
            if handle.read() == digest:
                return binary
    log_path = os.path.join(folder, "build.log")
    with open(log_path, "w") as log:
        for command in commands:
            log.write(" ".join(command) + "\n")
            log.flush()
            result = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT)
            if result.returncode != 0:
                break
    if result.returncode != 0:
        with open(log_path) as log:
            errors = [line.rstrip() for line in log if "%Error" in line]
        print(f"build of {file_list} failed, see {log_path}")
        for line in errors[:15]:
            print("  " + line)
        return None
    with open(stamp, "w") as handle:
        handle.write(digest)
    return binary


def assertion_lines(log_path):
    """Failed assertions and error reports of either simulator in a simulation log,
    each with its indented continuation line (time and scope) where there is one."""
    if not os.path.exists(log_path):
        return [f"no simulation log {log_path}"]
    found = []
    continued = False
    with open(log_path, errors="replace") as log:
        for line in log:
            if "assertion failed" in line.lower() or re.search(r"\berror\b", line, re.I):
                found.append(line.strip())
                continued = True
            elif continued and line[:1].isspace() and line.strip():
                found[-1] += " | " + line.strip()
                continued = False
            else:
                continued = False
    return found


def children_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def write_times(folder, ports, seconds):
    """CPU seconds of each step of a run, which make case-times gathers into TIMES."""
    with open(os.path.join(folder, "times.txt"), "w") as handle:
        handle.write(f"ports {ports}\n")
        for step, value in seconds.items():
            handle.write(f"{step} {value:.1f}\n")


def run_all(args):
    """Every case in order; the closing line adds up their checks."""
    passed = failed = 0
    for case in CASES:
        command = [sys.executable, os.path.abspath(__file__), case, "--seed", str(args.seed),
                   "--build", args.build, "--max-cycles", str(args.max_cycles),
                   "--cpu-limit", str(args.cpu_limit), "--timeout", str(args.timeout),
                   "--root", args.root]
        command += ["--four-state"] if args.four_state else []
        result = subprocess.run(command, capture_output=True, text=True)
        last = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else ""
        print(last or f"{case}: no result")
        try:
            counts = last.split(": ", 1)[1].split(", ")
            passed += int(counts[0].split()[0])
            failed += int(counts[1].split()[0])
        except (IndexError, ValueError):
            failed += 1
        if result.returncode != 0 and not last.endswith(" failed"):
            failed += 1
    print(f"top: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=CASES + ("all",))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.environ.get("TG_DV_BUILD",
                                                          os.path.join(ROOT, "build", "dv")))
    parser.add_argument("--rebuild", action="store_true")
    parser.add_argument("--ports", type=int, choices=(8, 32),
                        help="build size of a case that takes one (unicast_e2e, permutation_full, "
                        "permutation_sustained, uniform_random)")
    parser.add_argument("--long", action="store_true",
                        help="run the case's long form (build_long), as make test-long does")
    parser.add_argument("--root", default=ROOT, help="tree holding rtl/ and dv/tb/ to build")
    parser.add_argument("--max-cycles", type=int, default=400_000)
    parser.add_argument("--cpu-limit", type=int, default=1500, help="CPU seconds of simulation")
    parser.add_argument("--timeout", type=int,
                        help="wall seconds of simulation, four times the CPU limit by default")
    parser.add_argument("--four-state", action="store_true",
                        help="run in the four-state simulator named by TG_FOUR_STATE_SIM")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.root = os.path.abspath(args.root)
    args.timeout = args.timeout or 4 * args.cpu_limit
    if args.case == "all":
        return run_all(args)

    started = time.process_time()
    case = importlib.import_module(args.case)
    if args.long:
        if not hasattr(case, "build_long"):
            print(f"{args.case} has no long form")
            print(f"{args.case}: 0 passed, 1 failed")
            return 1
        stimulus = case.build_long(args.seed)
    elif args.ports:
        # Another size than the case's own, for a quick run or a check at full size
        stimulus = case.build(args.seed, ports=args.ports)
    else:
        stimulus = case.build(args.seed)
    suffix = "_long" if args.long else (f"_{args.ports}" if args.ports else "")
    folder = os.path.join(args.build, "runs", args.case + suffix)
    stimulus.save(folder)
    seconds = {"generate": time.process_time() - started}
    for name in ("tb_log.txt", "egress.pcap", "times.txt"):
        if os.path.exists(os.path.join(folder, name)):
            os.remove(os.path.join(folder, name))

    plusargs = [f"+stimulus={os.path.join(folder, 'stimulus.txt')}",
                f"+log={os.path.join(folder, 'tb_log.txt')}", f"+seed={args.seed}",
                f"+max_cycles={max(args.max_cycles, stimulus.notes.get('max_cycles', 0))}"]
    if args.four_state:
        # The four-state simulator's command line comes from the tool settings
        template = os.environ.get("TG_FOUR_STATE_SIM")
        if not template:
            print("TG_FOUR_STATE_SIM is not set, so the four-state run cannot start")
            print(f"{args.case}: 0 passed, 1 failed")
            return 1
        files = (f"-f rtl/tg_switch_{stimulus.num_ports}.f -f rtl/tg_chk.f "
                 "-f dv/tb/tg_tb.f")
        command = template.format(files=files, top="tg_tb_top", seed=args.seed).split()
        command += plusargs
        workdir = args.root
    else:
        binary = build(stimulus.num_ports, args.build, args.rebuild, args.root)
        if binary is None:
            print(f"{args.case}: 0 passed, 1 failed")
            return 1
        command = [binary] + plusargs
        if stimulus.notes.get("error_limit"):
            # A sweep runs on past a fired assertion, so that one run shows every failing trial
            command.append(f"+verilator+error+limit+{stimulus.notes['error_limit']}")
        workdir = folder
    # Beyond the output checks, an exit code, a time-out or a line of the log
    # in which a bound checker or the simulator reports an error fails the case
    faults = []
    before = children_seconds()
    # The simulation is limited in CPU seconds, so a case that shares a loaded machine
    # is never cut short, and in wall seconds only to end a hung run
    def limit_cpu():
        resource.setrlimit(resource.RLIMIT_CPU, (args.cpu_limit, args.cpu_limit + 10))

    try:
        with open(os.path.join(folder, "sim.log"), "w") as log:
            result = subprocess.run(command, cwd=workdir, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=args.timeout, preexec_fn=limit_cpu)
        if result.returncode in (-signal.SIGXCPU, -signal.SIGKILL):
            faults.append(f"simulation used more than {args.cpu_limit} CPU seconds")
        elif result.returncode != 0:
            faults.append(f"simulation exited with {result.returncode}, see {folder}/sim.log")
    except subprocess.TimeoutExpired:
        faults.append(f"simulation ran past {args.timeout} wall seconds")
    seconds["simulate"] = children_seconds() - before
    fired = assertion_lines(os.path.join(folder, "sim.log"))
    failures = len(faults) + len(fired)
    faults += [f"assertion: {line}" for line in fired[:20]]
    if len(fired) > 20:
        faults.append(f"assertion: {len(fired) - 20} more in {folder}/sim.log")
    check = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "scripts", "check_top.py"),
                            folder, "--name", args.case], capture_output=True, text=True)
    seconds["check"] = children_seconds() - before - seconds["simulate"]
    write_times(folder, stimulus.num_ports, seconds)
    lines = check.stdout.strip().splitlines()
    if not (lines and lines[-1].startswith(f"{args.case}: ")):
        # The checker itself failed, which counts against the case
        print(check.stdout, end="")
        print(check.stderr[-2000:], end="")
        print("\n".join(faults + [f"{args.case}: 0 passed, {1 + failures} failed"]))
        return 1
    if not failures:
        print(check.stdout, end="")
        return check.returncode
    counts = lines[-1].split(": ", 1)[1].split(", ")
    lines[-1] = f"{args.case}: {counts[0]}, {int(counts[1].split()[0]) + failures} failed"
    print("\n".join(lines[:-1] + faults + lines[-1:]))
    return 1


if __name__ == "__main__":
    sys.exit(main())
