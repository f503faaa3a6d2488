#!/usr/bin/env python3
"""Layout summary of the slice units."""

import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SUMMARY_KEYS = ("cells", "macros", "area", "utilization", "unrouted")

NUMBER = r"-?\d+(?:\.\d+)?"
ENDPOINT = re.compile(rf"^(\S.*?)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)$")
SECTION = re.compile(r"^corner (\S+) (setup|hold) (worst|failing)$")
FRAME = re.compile(
    r"^$|^(max_delay/setup|min_delay/hold) group \S+$|^Required\s+Actual$"
    r"|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$"
)
ROUTE_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


class ReportError(Exception):
    pass


def read_summary(path):
    """Read the key and value lines that the final hook writes."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or words[0] not in SUMMARY_KEYS or not re.fullmatch(NUMBER, words[1]):
            raise ReportError(f"unparsed line in {path.name}: '{line}'")
        values[words[0]] = float(words[1])
    for key in SUMMARY_KEYS:
        if key not in values:
            raise ReportError(f"no {key} line in {path.name}")
    return values


def read_timing(path):
    """Return the worst slack and total negative slack of each corner and check."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        line = line.rstrip()
        match = SECTION.match(line)
        if match:
            current = match.groups()
            if current in sections:
                raise ReportError(f"section '{line}' twice in {path.name}")
            sections[current] = []
            continue
        if current is None:
            raise ReportError(f"line before the first section in {path.name}: '{line}'")
        if line == "No paths found.":
            continue
        match = ENDPOINT.match(line.strip())
        if match:
            sections[current].append(float(match.group(4)))
        elif not FRAME.match(line.strip()):
            raise ReportError(f"unparsed line in {path.name}: '{line}'")

    figures = {}
    for corner in CORNERS:
        for check in CHECKS:
            worst = sections.get((corner, check, "worst"))
            failing = sections.get((corner, check, "failing"))
            if worst is None or failing is None:
                raise ReportError(f"no {corner} {check} section in {path.name}")
            if not worst:
                raise ReportError(f"no {corner} {check} path in {path.name}")
            figures[(corner, check)] = (min(worst), sum(s for s in failing if s < 0))
    return figures


def read_drc(route_log, drc_report):
    """Count the violations left by the router."""
    if not route_log.is_file():
        raise ReportError(f"missing {route_log}")
    if not drc_report.is_file():
        raise ReportError(f"missing {drc_report}")
    counts = ROUTE_COUNT.findall(route_log.read_text())
    if not counts:
        raise ReportError(f"no violation count in {route_log.name}")
    listed = sum(1 for line in drc_report.read_text().splitlines() if line.startswith("violation type:"))
    return max(int(counts[-1]), listed)


def read_constraints(path):
    """Return the warnings of the constraint check, which is empty when clean."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    warnings = []
    for line in path.read_text().splitlines():
        if line.startswith("Warning: "):
            warnings.append(line[len("Warning: "):])
        elif not line.startswith("  "):
            raise ReportError(f"unparsed line in {path.name}: '{line}'")
    return warnings


def judge(build, unit):
    """Read the reports of one unit and return its row and failures."""
    work = build / unit
    reports = work / "reports" / PLATFORM / unit / VARIANT
    logs = work / "logs" / PLATFORM / unit / VARIANT
    summary = read_summary(reports / "unit_summary.rpt")
    timing = read_timing(reports / "unit_timing.rpt")
    drc = read_drc(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    constraints = read_constraints(reports / "unit_constraints.rpt")
    run_time = work / "run_time.txt"
    minutes = f"{int(run_time.read_text()) / 60:.0f}" if run_time.is_file() else "?"

    failures = list(constraints)
    if summary["unrouted"] > 0:
        failures.append(f"{summary['unrouted']:.0f} unrouted nets")
    if drc > 0:
        failures.append(f"{drc} router DRC violations")
    for (corner, check), (worst, total) in timing.items():
        if worst < 0:
            failures.append(f"{corner} {check} worst slack {worst:.1f} ps")

    row = [unit, f"{summary['cells']:.0f}", f"{summary['macros']:.0f}", f"{summary['area']:.0f}",
           f"{summary['utilization']:.1f}"]
    for check in CHECKS:
        for corner in CORNERS:
            worst, total = timing[(corner, check)]
            row += [f"{worst:.1f}", f"{total:.1f}"]
    row += [f"{summary['unrouted']:.0f}", str(drc), "fail" if failures else "pass", minutes]
    return row, failures


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ["unit", "cells", "macros", "area um2", "util %",
              "setup WC", "TNS", "setup BC", "TNS", "hold WC", "TNS", "hold BC", "TNS",
              "unrouted", "DRC", "result", "min"]
    rows = [header]
    failed = 0
    for unit in units:
        print(f"[pnr] reading the reports of {unit}", file=sys.stderr)
        try:
            row, failures = judge(build, unit)
        except ReportError as error:
            row, failures = [unit] + ["-"] * 14 + ["fail", "-"], [str(error)]
        rows.append(row)
        for failure in failures:
            print(f"[pnr] {unit}: {failure}", file=sys.stderr)
        failed += bool(failures)

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    print(f"[pnr] {len(units) - failed} units pass, {failed} fail")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
