#!/usr/bin/env python3
"""Synthesis timing table"""

import sys
from pathlib import Path

FIELDS = ("design", "cells", "macros", "buffers", "worst_setup_slack_ps", "failing_endpoints")


def read_summary(path):
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or words[0] not in FIELDS or words[0] in values:
            raise ValueError(f"{path}: cannot parse '{line}'")
        values[words[0]] = words[1]
    missing = [field for field in FIELDS if field not in values]
    if missing:
        raise ValueError(f"{path}: missing {' '.join(missing)}")
    return values


def main():
    reports, variant, designs = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
    failed = []
    print(f"{'Design':<10} {'Cells':>9} {'Macros':>6} {'Buffers':>8} {'WNS (ps)':>9} {'Failing':>8}")
    for design in designs:
        summary = reports / design / variant / "sta_summary.txt"
        try:
            values = read_summary(summary)
            cells = int(values["cells"])
            macros = int(values["macros"])
            buffers = int(values["buffers"])
            slack = float(values["worst_setup_slack_ps"])
            failing = int(values["failing_endpoints"])
        except (OSError, ValueError) as error:
            print(f"{design:<10} {'no report':>9}  {error}")
            failed.append(design)
            continue
        print(f"{design:<10} {cells:>9} {macros:>6} {buffers:>8} {slack:>9.1f} {failing:>8}")
        if slack < 0 or failing > 0:
            failed.append(design)
    if failed:
        print(f"synth: FAILED: {' '.join(failed)}")
        return 1
    print("synth: every design meets setup at the slow corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
