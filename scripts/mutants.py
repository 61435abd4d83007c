#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv, or run them on copies of the tree."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
RANDOM_SOURCE = ROOT / "dv/mutants/random_source.bin"
WORK = ROOT / "build/mutants"
HEADER = ("# Deliberate test bugs: each row is applied to a copy of the tree under "
          "build/mutants/<id>/ and never to the product.")
COLUMNS = ["id", "file", "line", "old", "new", "unit", "class", "operator", "test", "waiver"]
NOT_COVERED = "not covered yet"
SKIPPED_UNITS = {"common", "chk", "top"}
# A run is limited in CPU seconds, so that a mutant run at low priority on a busy
# machine is never cut short, and in wall seconds only as a last resort
RUN_CPU_S = 900
RUN_TIMEOUT_S = 4 * RUN_CPU_S
# CPU and wall seconds of each build and run, by tree, test and step, for the log and
# the results table
SECONDS = {}
CCACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"

SKIP_LINE = re.compile(
    r"^\s*($|//|/\*|\*|`|module\b|endmodule|import\b|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|typedef\b|logic\b|bit\b|int\b|genvar\b|end\b|begin\b|else\s*(begin)?\s*$|"
    r"default\b|always|assign\s*$|case\b|unique|priority|for\b|\)|\.|assert|assume|cover)")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$")
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?)([A-Za-z_][\w.\[\]:+\-]*)(\s*<?=\s*)(.+);\s*$")
ENABLE_NAME = re.compile(r"(_en|_enable|_we|_write|_valid|_ready|_push|_pop|_load)(_q|_d|_s\d+)?$")
STATE_RHS = re.compile(r"^(STATE|ST)_[A-Z0-9_]+$")
CONSTANT = re.compile(r"(?<![\w'])(\d+)'([dh])([0-9A-Fa-f_]+)|(?<![\w'.\[])(\d+)(?![\w'])")
BARE_CONSTANT = re.compile(r"^(\d*'[bdh]?[0-9a-fA-F_]+|\d+|'[01]|[A-Z][A-Z0-9_]*)$")
TERM = (r"!?~?(?:(?:[A-Za-z_][\w.]*|\d+)'?\([^()]*\)|\d*'[bdh][0-9a-fA-F_]+|"
        r"[A-Za-z_][\w.]*(?:\[[^\]]*\])*|\d+|\([^()]*\))")
DROP = re.compile(r"\s(&&|\|\||\+|-|\||&|\^)\s(" + TERM + r")")


def line_class(text):
    """Control lines are conditions, state updates and enables; other assignments are datapath."""
    if CONDITION.match(text):
        return "control"
    match = ASSIGN.match(text)
    if not match:
        return None
    name, value = match.group(2), match.group(4).strip()
    base = name.split("[")[0].split(".")[-1]
    if ENABLE_NAME.search(base) or "state" in base or STATE_RHS.match(value):
        return "control"
    return "datapath"


def outside_brackets(text, start):
    return text[:start].count("[") == text[:start].count("]")


def first_constant(text, offset):
    """First literal at or after offset that is not inside a bit select."""
    for match in CONSTANT.finditer(text, offset):
        if outside_brackets(text, match.start()):
            return match
    return None


def bump_constant(match):
    if match.group(1):
        width, radix, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
        value = int(digits, 16 if radix == "h" else 10) + 1
        value %= 1 << int(width)
        return f"{width}'{radix}{value:x}" if radix == "h" else f"{width}'d{value}"
    return str(int(match.group(4)) + 1)


def mutations(text):
    """Every mutant of one line, as (operator, new text)."""
    result = []
    condition = CONDITION.match(text)
    assign = ASSIGN.match(text)
    if condition:
        result.append(("invert condition", f"{condition.group(1)}(!({condition.group(2)})){condition.group(3) or ''}"))
    for old, new in (("==", "!="), ("!=", "==")):
        if old in text:
            result.append((f"swap {old} and {new}", text.replace(old, new, 1)))
            break
    constant = first_constant(text, text.find("=") + 1 if assign else 0)
    if constant:
        result.append(("off-by-one constant", text[:constant.start()] + bump_constant(constant) +
                       text[constant.end():]))
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in text:
            result.append((f"swap {old} and {new}", text.replace(old, new, 1)))
            break
    drop = DROP.search(text)
    if drop:
        result.append(("drop a term", text[:drop.start()] + text[drop.end():]))
    value = assign.group(4).strip() if assign else ""
    if (assign and ENABLE_NAME.search(assign.group(2).split("[")[0]) and not BARE_CONSTANT.match(value)
            and not re.search(r"[+\-]", value)):
        for level in ("1'b0", "1'b1"):
            result.append((f"stuck-at {level[-1]}", f"{assign.group(1)}{assign.group(2)}{assign.group(3)}{level};"))
    return [(operator, new) for operator, new in result if new != text]


def unit_tests(rel_file):
    """Unit tests whose file list names the file."""
    tests = []
    for sim_f in sorted(ROOT.glob("dv/unit/*/sim.f")):
        if any(line.strip() == rel_file for line in sim_f.read_text().splitlines()):
            tests.append(sim_f.parent.name)
    return ",".join(tests) or NOT_COVERED


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def write_table(rows):
    with TABLE.open("w") as table:
        table.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(count):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for path in sorted(ROOT.glob("rtl/*/*.sv")):
        unit = path.parent.name
        if unit in SKIPPED_UNITS:
            continue
        rel = str(path.relative_to(ROOT))
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "\t" in text or "rst_n" in text or SKIP_LINE.match(text) or (rel, str(number)) in taken:
                continue
            kind = line_class(text.split("//")[0].rstrip())
            if kind:
                for index, (operator, _) in enumerate(mutations(text.split("//")[0].rstrip())):
                    candidates.append(f"{rel}\t{number}\t{unit}\t{kind}\t{index}")
    if not candidates:
        sys.exit("draw: no candidate lines under rtl/")

    shuffled = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input="\n".join(candidates) + "\n",
                              capture_output=True, text=True, check=True).stdout.split("\n")
    # Split so that the whole table stays half control, which differs from
    # halving the count when rows of one class were removed before an odd draw
    control = max(0, min(count, (len(rows) + count) // 2 - sum(row["class"] == "control" for row in rows)))
    picks = []
    units = sorted({line.split("\t")[2] for line in candidates})
    for kind, wanted in (("control", control), ("datapath", count - control)):
        chosen = []
        cap = -(-wanted // len(units))
        for capped in (True, False):
            for line in shuffled:
                if len(chosen) == wanted or not line:
                    break
                rel, number, unit, line_kind, index = line.split("\t")
                used = {(pick[0], pick[1]) for pick in picks + chosen}
                if line_kind != kind or (rel, number) in used:
                    continue
                if capped and sum(pick[2] == unit for pick in chosen) >= cap:
                    continue
                chosen.append((rel, number, unit, kind, int(index)))
        picks += chosen

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for rel, number, unit, kind, index in picks:
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        code, comment = text.split("//")[0].rstrip(), ""
        operator, new = mutations(code)[index]
        rows.append(dict(id=f"M{next_id:03d}", file=rel, line=number, old=text, new=new + comment, unit=unit,
                         **{"class": kind}, operator=operator, test=unit_tests(rel), waiver="-"))
        next_id += 1
    write_table(rows)
    print(f"draw: {len(picks)} rows added to {TABLE.relative_to(ROOT)}")


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, destination / folder, ignore=shutil.ignore_patterns("mutants"))


def build_environment():
    """Compiler cache shared by the base tree and every mutant. A mutant changes one
    line, so the C++ files that do not hold it, and the simulator's own runtime
    files, are found in the cache."""
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.update(OBJCACHE="ccache", CCACHE_DIR=str(WORK / "ccache"), CCACHE_BASEDIR=str(WORK),
                           CCACHE_SLOPPINESS=CCACHE_SLOPPINESS)
    return environment


def run_timed(command, cwd, out, env=None, timeout=None):
    """Exit code (None past the wall time-out), CPU seconds and wall seconds of one
    command, its children included."""
    started = time.monotonic()
    process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env,
                               start_new_session=True)
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if timeout and time.monotonic() - started > timeout:
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(process.pid, 0)
            timed_out = True
            break
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    code = None if timed_out else process.returncode
    return code, usage.ru_utime + usage.ru_stime, time.monotonic() - started


def run_unit_test(tree, name):
    """Build and run one unit test in a tree: 'build error', 'timeout', 'pass' or 'fail'."""
    log = tree / f"build/unit/{name}/mutant.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    # The unit test command of the Makefile without coverage, which would double the
    # compile time and is not used here
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", "2",
             "--MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0", "--top-module",
             f"tb_{name}", "-f", f"dv/unit/{name}/sim.f", "-Mdir", f"build/unit/{name}", "-LDFLAGS", "-lz"]
    with log.open("w") as out:
        code, cpu, wall = run_timed(build, tree, out, env=build_environment())
        SECONDS[(tree.name, name, "build")] = (cpu, wall)
        if code != 0:
            return "build error"
        # The shell sets the limit and then becomes the test, so a run past it ends on SIGXCPU
        command = ["bash", "-c", f'ulimit -t {RUN_CPU_S} && exec "$0" "$@"',
                   f"build/unit/{name}/Vtb_{name}", "+seed=1"]
        code, cpu, wall = run_timed(command, tree, out, timeout=RUN_TIMEOUT_S)
        SECONDS[(tree.name, name, "run")] = (cpu, wall)
        if code is None or code in (-signal.SIGXCPU, -signal.SIGKILL):
            return "timeout"
    closing = re.search(rf"^{name}: (\d+) passed, (\d+) failed$", log.read_text(), re.M)
    if code == 0 and closing and int(closing.group(1)) > 0 and closing.group(2) == "0":
        return "pass"
    return "fail"


def step_seconds(tree, name):
    """CPU and wall seconds of one test's build and run in one tree, for the log."""
    parts = []
    for step in ("build", "run"):
        cpu, wall = SECONDS.get((tree, name, step), (0, 0))
        parts.append(f"{step} {cpu:.0f} CPU s in {wall:.0f} s")
    return ", ".join(parts)


def row_seconds(tree):
    return sum(cpu for (name, _, _), (cpu, _) in SECONDS.items() if name == tree)


def clear_tree(tree):
    """Remove a finished mutant's sources and objects, keeping its logs. Each tree
    holds full simulator builds, and thirty of them kept to the end of a CI run
    took as much disk as the rest of the run."""
    for folder in ("rtl", "dv"):
        shutil.rmtree(tree / folder, ignore_errors=True)
    for path in sorted((tree / "build").glob("**/*"), reverse=True):
        if path.is_dir():
            if not any(path.iterdir()):
                path.rmdir()
        elif path.suffix != ".log":
            path.unlink()


def run_mutant(row):
    tree = WORK / row["id"]
    try:
        return apply_and_test(row, tree)
    finally:
        clear_tree(tree)


def apply_and_test(row, tree):
    copy_tree(tree)
    path = tree / row["file"]
    if not path.exists():
        return "line gone", "-"
    lines = path.read_text().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number] != row["old"]:
        matches = [index for index, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return "line gone", "-"
        number = matches[0]
    lines[number] = row["new"]
    path.write_text("\n".join(lines))
    for name in row["test"].split(","):
        outcome = run_unit_test(tree, name)
        if outcome == "build error":
            return "does not build", name
        if outcome == "timeout":
            return "timed out", name
        if outcome == "fail":
            return "killed", name
    proof = ROOT / "dv/mutants/equiv" / f"{row['id']}.ys"
    if proof.exists():
        # A survivor with an equivalence script is proved against the base tree
        log = tree / "build/equiv.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        with log.open("w") as out:
            code = subprocess.run(["yosys", "-q", "-s", str(proof)], cwd=tree, stdout=out,
                                  stderr=subprocess.STDOUT).returncode
        return ("proved equivalent", "equivalence") if code == 0 else ("survived", row["test"])
    return "survived", row["test"]


def run(jobs, only):
    rows = [row for row in read_table() if not only or row["id"] in only]
    if not rows:
        sys.exit(f"mutants: no rows in {TABLE.relative_to(ROOT)}")
    active = []
    for row in rows:
        if row["test"] == NOT_COVERED:
            print(f"{row['id']} {row['unit']}: not run, its unit has no passing test in CI yet")
        elif any(not (ROOT / f"dv/unit/{name}/sim.f").exists() for name in row["test"].split(",")):
            print(f"{row['id']} {row['unit']}: not run, test {row['test']} is missing")
            active.append(dict(row, outcome="test missing"))
        elif unit_tests(row["file"]) == NOT_COVERED or not set(row["test"].split(",")) <= set(
                unit_tests(row["file"]).split(",")):
            print(f"{row['id']} {row['unit']}: not run, test {row['test']} does not read {row['file']}")
            active.append(dict(row, outcome="test missing"))
        else:
            active.append(row)

    if not active:
        print("mutants: no row runs in CI yet")
        return 0
    base = WORK / "base"
    copy_tree(base)
    tests = {name for row in active if "outcome" not in row for name in row["test"].split(",")}
    # The base run of the test that most rows wait for starts first. Each row starts
    # once the base runs of its own tests are done, so no worker waits for the
    # slowest base run, and of the rows that become ready together the longest
    # starts first, by the seconds of their tests in the base tree.
    tests = sorted(tests, key=lambda name: (-sum(name in row["test"].split(",") for row in active), name))
    baseline = {}
    pending = [row for row in active if "outcome" not in row]
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_unit_test, base, name): ("base", name) for name in tests}
        while futures:
            done, _ = concurrent.futures.wait(futures, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = futures.pop(future)
                if kind == "base":
                    baseline[item] = future.result()
                    print(f"base {item}: {baseline[item]}, {step_seconds('base', item)}", flush=True)
                else:
                    item["outcome"], item["by"] = future.result()
                    print(f"{item['id']}: {item['outcome']} ({item['by']}), "
                          f"{row_seconds(item['id']):.0f} CPU s", flush=True)
            ready = [row for row in pending if all(name in baseline for name in row["test"].split(","))]
            ready.sort(key=lambda row: -sum(SECONDS.get(("base", name, step), (0, 0))[0]
                                            for name in row["test"].split(",") for step in ("build", "run")))
            for row in ready:
                pending.remove(row)
                broken = [name for name in row["test"].split(",") if baseline[name] != "pass"]
                if broken:
                    row["outcome"], row["by"] = "baseline fails", ",".join(broken)
                else:
                    futures[pool.submit(run_mutant, row)] = ("mutant", row)

    waived = [row for row in active if row["outcome"] == "survived" and row["waiver"] not in ("", "-")]
    counts = {}
    with (WORK / "results.tsv").open("w") as results:
        for row in active:
            if row in waived:
                row["outcome"] = "survived, waived"
            counts[row["outcome"]] = counts.get(row["outcome"], 0) + 1
            results.write(f"{row['id']}\t{row['outcome']}\t{row.get('by', '-')}\t{row_seconds(row['id']):.0f}\n")
            print(f"{row['id']} {row['file']}:{row['line']} {row['operator']}: {row['outcome']} ({row.get('by', '-')})")
    print("mutants: " + ", ".join(f"{value} {key}" for key, value in sorted(counts.items())))
    failing = sum(counts.get(key, 0) for key in ("survived", "timed out", "baseline fails", "test missing"))
    if len(waived) > 2:
        print("mutants: more than two survivors are waived")
        failing += 1
    return 1 if failing else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the table (30 on the first draw)")
    draw_parser.add_argument("--count", type=int, default=30)
    run_parser = commands.add_parser("run", help="apply each mutant to a copy and run its unit test")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count)
        return 0
    return run(args.jobs, set(args.ids))


if __name__ == "__main__":
    sys.exit(main())
