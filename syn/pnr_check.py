#!/usr/bin/env python3
"""Layout report check"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STEP_TIME = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)\.?$")


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def read_corners(path):
    figures = {}
    for line in read_report(path):
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("design", "cells", "macros", "area_um2", "unrouted_nets"):
            figures[fields[0]] = fields[1] if fields[0] == "design" else float(fields[1])
        elif len(fields) == 6 and fields[0] == "corner" and fields[1] in CORNERS:
            check = fields[2].split("_")[0]
            if check not in CHECKS or fields[2] != f"{check}_ws_ps" or fields[4] != f"{check}_failing":
                raise ReportError(f"{path}: cannot parse '{line}'")
            figures[(fields[1], check)] = (float(fields[3]), int(fields[5]))
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    needed = ["cells", "macros", "area_um2", "unrouted_nets"]
    needed += [(corner, check) for corner in CORNERS for check in CHECKS]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def count_drc(report_path, log_path):
    # Count violations in the router report and take the last count the router logged
    violations = 0
    for line in read_report(report_path):
        if line.startswith("violation type:"):
            violations += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{report_path}: cannot parse '{line}'")
    logged = [int(match.group(1)) for line in read_report(log_path)
              if (match := ROUTE_VIOLATIONS.search(line.strip()))]
    if not logged:
        raise ReportError(f"{log_path}: no violation count from the detailed router")
    return max(violations, logged[-1])


def read_finish(path):
    figures = {}
    for line in read_report(path):
        for key in ("tns max", "worst slack max"):
            if line.startswith(key + " "):
                try:
                    figures[key] = float(line[len(key):])
                except ValueError:
                    raise ReportError(f"{path}: cannot parse '{line}'") from None
    missing = [key for key in ("tns max", "worst slack max") if key not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_steps(log_dir):
    # Sum the wall time and take the peak memory of every flow step
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for log in sorted(log_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = STEP_TIME.search(line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(memory))
                steps += 1
    if steps == 0:
        raise ReportError(f"{log_dir}: no step times")
    return seconds, peak_kb


def check_run(work, run, design):
    reports = work / "reports" / "asap7" / design / run
    logs = work / "logs" / "asap7" / design / run
    corners = read_corners(reports / "pnr_corners.txt")
    finish = read_finish(reports / "6_finish.rpt")
    drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    seconds, peak_kb = read_steps(logs)

    print(f"pnr-check: {run} ({design}) cells {corners['cells']:.0f} macros {corners['macros']:.0f} "
          f"area {corners['area_um2']:.1f} um2, {seconds / 60:.0f} min, peak {peak_kb / 1048576:.1f} GB")
    errors = []
    for corner in CORNERS:
        for check in CHECKS:
            slack, failing = corners[(corner, check)]
            print(f"pnr-check: {run} {corner} {check} worst slack {slack:.1f} ps, {failing} failing endpoints")
            if slack < 0 or failing:
                errors.append(f"{corner} {check} slack {slack:.1f} ps")
    print(f"pnr-check: {run} router DRC {drc}, unrouted nets {corners['unrouted_nets']:.0f}")
    if drc:
        errors.append(f"{drc} router DRC violations")
    if corners["unrouted_nets"]:
        errors.append(f"{corners['unrouted_nets']:.0f} unrouted nets")
    if finish["worst slack max"] < 0 or finish["tns max"] < 0:
        errors.append(f"final report worst slack {finish['worst slack max']} ps")
    return errors


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py WORK RUN:DESIGN...")
    work = Path(sys.argv[1])
    failed = []
    for spec in sys.argv[2:]:
        run, _, design = spec.partition(":")
        print(f"pnr-check: {run}, reading {design} reports")
        try:
            errors = check_run(work, run, design)
        except (ReportError, OSError, ValueError) as error:
            errors = [str(error)]
        for error in errors:
            print(f"pnr-check: {run} FAIL {error}")
        if errors:
            failed.append(run)
    if failed:
        print(f"pnr-check: FAIL {' '.join(failed)}")
        sys.exit(1)
    print(f"pnr-check: PASS {len(sys.argv) - 2} runs")


if __name__ == "__main__":
    main()
