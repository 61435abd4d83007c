#!/usr/bin/env python3
"""Pass or fail one routed unit from the layout flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ENDPOINT = re.compile(
    r"^(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?)\s+"
    r"(-?\d+(?:\.\d+)?) \((MET|VIOLATED)\)$"
)
# Lines of report_checks -format end that carry no endpoint
FRAME = re.compile(
    r"^$|^No paths found\.$|^(max|min)_delay/(setup|hold) group \S+$"
    r"|^\s*Required\s+Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$"
)


class ReportError(Exception):
    pass


def endpoints(path):
    """Endpoint lines of a report_checks -format end report, as matches of ENDPOINT."""
    if not path.is_file():
        raise ReportError(f"{path} missing")
    ends = []
    for line in path.read_text().splitlines():
        line = line.rstrip()
        match = ENDPOINT.match(line)
        if match:
            ends.append(match)
        elif not FRAME.match(line):
            raise ReportError(f"{path}: unparsed line: {line!r}")
    return ends


def endpoint_slacks(path):
    return [float(match.group(5)) for match in endpoints(path)]


def corner_figures(reports, corner, delay):
    base = reports / f"6_signoff_{corner}_{delay}"
    worst = endpoint_slacks(Path(f"{base}_worst.rpt"))
    if not worst:
        raise ReportError(f"{base}_worst.rpt has no constrained endpoint")
    violators = endpoint_slacks(Path(f"{base}_violators.rpt"))
    if any(slack >= 0 for slack in violators):
        raise ReportError(f"{base}_violators.rpt lists a met endpoint")
    return min(worst), sum(violators), len(violators)


def router_violations(reports, logs):
    drc = reports / "5_route_drc.rpt"
    log = logs / "5_2_route.log"
    if not drc.is_file() or not log.is_file():
        raise ReportError(f"{drc} or {log} missing")
    markers = sum(1 for line in drc.read_text().splitlines()
                  if line.startswith("violation type"))
    counts = re.findall(r"Number of violations = (\d+)\.", log.read_text())
    if not counts:
        raise ReportError(f"{log} gives no violation count")
    return max(markers, int(counts[-1]))


def routed_nets(reports):
    path = reports / "6_signoff_nets.rpt"
    if not path.is_file():
        raise ReportError(f"{path} missing")
    match = re.match(r"nets (\d+) unrouted (\d+)$", path.read_text().splitlines()[0])
    if not match:
        raise ReportError(f"{path}: unparsed first line")
    return int(match.group(1)), int(match.group(2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--unit", required=True)
    args = parser.parse_args()

    failures = []
    lines = [f"unit {args.unit}"]

    # Each section stands alone, so a layout that stopped early still shows
    # how far it got
    def section(body):
        try:
            body()
        except (ReportError, OSError, KeyError, ValueError, IndexError) as error:
            failures.append(f"no result: {error}")

    def cells():
        metrics = json.loads((args.logs / "6_report.json").read_text())
        lines.append("standard cells after routing "
                     f"{metrics['finish__design__instance__count__stdcell']}")

    def timing():
        for corner in CORNERS:
            for delay, check in (("max", "setup"), ("min", "hold")):
                worst, total, count = corner_figures(args.reports, corner, delay)
                lines.append(f"{corner} {check} WNS {worst:.1f} ps TNS {total:.1f} ps "
                             f"failing endpoints {count}")
                if worst < 0:
                    failures.append(f"{corner} {check} slack {worst:.1f} ps")

    def drc():
        count = router_violations(args.reports, args.logs)
        lines.append(f"router DRC violations {count}")
        if count:
            failures.append(f"{count} router DRC violations")

    def nets():
        total, unrouted = routed_nets(args.reports)
        lines.append(f"nets {total} routed {total - unrouted}")
        if unrouted or total == 0:
            failures.append(f"{unrouted} of {total} nets unrouted")

    def segments():
        for path in sorted(args.reports.glob("6_signoff_segment_*.rpt")):
            name = path.stem.removeprefix("6_signoff_segment_")
            ends = endpoints(path)
            if not ends:
                raise ReportError(f"{path} has no constrained path")
            worst = min(ends, key=lambda match: float(match.group(5)))
            lines.append(f"segment {name} at WC: {worst.group(1)} required {worst.group(3)} "
                         f"arrival {worst.group(4)} slack {worst.group(5)} ps")

    def outputs():
        path = args.reports / "6_signoff_outputs.rpt"
        if path.is_file() and path.read_text().strip() == "every output ends a segment":
            lines.append("every output ends a segment")
            return
        arrivals = [float(match.group(4)) for match in endpoints(path)]
        if not arrivals:
            raise ReportError(f"{path} has no output path")
        lines.append(f"latest arrival at any other output, WC: {max(arrivals):.1f} ps")

    for body in (cells, timing, drc, nets, segments, outputs):
        section(body)

    print("\n".join(lines))
    for failure in failures:
        print(f"FAILED: {failure}")
    print(f"layout check {args.unit}: {'fail' if failures else 'pass'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
