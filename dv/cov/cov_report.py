#!/usr/bin/env python3
"""Coverage report"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

# Units and the RTL files they own, first match wins
UNITS = [
    ("cmd", r"fsh_cmd.*"),
    ("idx", r"fsh_idx.*"),
    ("issue", r"fsh_issue"),
    ("rob", r"fsh_rob.*"),
    ("hot", r"fsh_hot.*"),
    ("deq", r"fsh_deq"),
    ("pool", r"fsh_pool"),
    ("spad", r"fsh_spad"),
    ("ia", r"fsh_ia.*"),
    ("flat", r"fsh_flat"),
    ("ow", r"fsh_ow.*"),
    ("grad", r"fsh_grad.*"),
    ("top", r"fsh_top"),
    ("fp", r"fsh_(fp32|bf16|fp16|fp8)_\w+|fsh_lzc"),
    ("prims", r"fsh_(fifo|skid|rr_arb|rst_sync|ram_sp|ram_1r1w|secded_enc|secded_dec)"),
    ("pkg", r"fsh_.*pkg"),
]

# Verilator puts no points into continuous assignments, so fsh_top, which
# holds only instances, may have none, and so may the packages
OPTIONAL_UNITS = {"pkg", "top"}

# Report the package functions without holding them to the threshold. Their
# points are shared by every caller, some functions run only at elaboration,
# and Verilator 5.052 does not count a case item or branch that returns.
REPORT_ONLY_UNITS = {"pkg"}

LINE_KINDS = {"block"}
BRANCH_KINDS = {"if", "elsif", "else", "case"}
HEADER = "# SystemC::Coverage-3"
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
PLAN_NAME_RE = re.compile(r"``(c_\w+|cg_\w+)``")


class ReportError(Exception):
    pass


def unit_of(stem):
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, stem):
            return unit
    return None


def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            raise ReportError(f"unparsed coverage key field {item!r}")
        fields[name] = value
    return fields


def merge(dat_files, merged):
    command = ["verilator_coverage", "--write", str(merged)] + [str(f) for f in dat_files]
    try:
        result = subprocess.run(command, capture_output=True, text=True, check=False)
    except OSError as error:
        raise ReportError(f"verilator_coverage did not run: {error}") from error
    if result.returncode != 0 or not merged.is_file():
        raise ReportError(f"verilator_coverage failed: {result.stdout}{result.stderr}")


def read_points(merged):
    lines = merged.read_text(encoding="utf-8", errors="strict").splitlines()
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{merged}: missing header line")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        match = POINT_RE.match(line)
        if not match:
            raise ReportError(f"{merged}:{number}: unparsed line {line[:80]!r}")
        points.append((parse_key(match.group(1)), int(match.group(2))))
    if not points:
        raise ReportError(f"{merged}: no coverage points")
    return points


def read_exclusions(path, rtl_dir):
    exclusions = []
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        columns = line.split("\t")
        if len(columns) != 4 or not all(column.strip() for column in columns):
            raise ReportError(f"{path}:{number}: expected file, lines, text and reason")
        name, span, text, reason = columns
        source = rtl_dir / name
        if not source.is_file():
            raise ReportError(f"{path}:{number}: no RTL file {name}")
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line range {span!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        source_lines = source.read_text(encoding="utf-8").splitlines()
        if last < first or last > len(source_lines) or text not in source_lines[first - 1]:
            raise ReportError(f"{path}:{number}: {name} line {first} no longer reads {text!r}")
        exclusions.append({"file": name, "first": first, "last": last, "reason": reason,
                           "where": f"{path.name}:{number}", "used": 0})
    return exclusions


def excluded_by(exclusions, name, line):
    for exclusion in exclusions:
        if exclusion["file"] == name and exclusion["first"] <= line <= exclusion["last"]:
            return exclusion
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dat-dir", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--plan", type=pathlib.Path, required=True)
    parser.add_argument("--rtl-dir", type=pathlib.Path, default=pathlib.Path("rtl"))
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--known-fail", default="", type=lambda text: set(text.split()),
                        help="test groups whose failing runs are listed known issues")
    args = parser.parse_args()

    try:
        return report(args)
    except (ReportError, OSError, UnicodeDecodeError) as error:
        print(f"coverage: FAIL, {error}")
        return 1


def report(args):
    failures = []

    # Collect the run files
    dat_files = sorted(args.dat_dir.glob("*.dat")) if args.dat_dir.is_dir() else []
    if not dat_files:
        raise ReportError(f"no coverage files in {args.dat_dir}")
    empty = [f for f in dat_files if f.stat().st_size == 0]
    for f in empty:
        if group_of(run_name(f)) in args.known_fail:
            print(f"coverage: {f.name} is empty, a run of a listed known issue, not counted")
        else:
            failures.append(f"{f.name} is empty, so its run ended before writing coverage")
    good = [f for f in dat_files if f.stat().st_size != 0]
    groups = collections.Counter(group_of(run_name(f)) for f in good)
    print(f"coverage: merging {len(good)} run files "
          + ", ".join(f"{g} {n}" for g, n in sorted(groups.items())))
    if not good:
        raise ReportError("every coverage file is empty")

    # Merge with verilator_coverage and read the merged database
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    merged.unlink(missing_ok=True)
    merge(good, merged)
    points = read_points(merged)
    print(f"coverage: read {len(points)} points from {merged}")

    # Tag each cover point with the run groups that hit it
    hit_by = collections.defaultdict(set)
    for f in good:
        group = run_name(f)
        for fields, count in read_points(f):
            if count and fields.get("t") in ("user", "covergroup"):
                hit_by[cover_name(fields)].add(group)

    # Annotate the sources for reading the missed points
    annotate = subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                               "--annotate-points", str(merged)],
                              capture_output=True, text=True, check=False)
    if annotate.returncode != 0:
        raise ReportError(f"verilator_coverage --annotate failed: {annotate.stderr}")

    exclusions = read_exclusions(args.exclusions, args.rtl_dir)
    rtl_names = {p.name for p in args.rtl_dir.glob("*.sv")}

    # Fold the instances of every RTL point together. A source line counts
    # as hit when any point that names it in its source list was hit.
    branches = {}
    source_lines = {}
    covers = collections.defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind in ("user", "covergroup"):
            covers[cover_name(fields)] += count
            continue
        if kind not in ("line", "branch"):
            raise ReportError(f"unknown coverage type {kind!r} at {fields.get('f')}")
        path = pathlib.PurePath(fields.get("f", ""))
        if path.parent.name != "rtl" or path.name not in rtl_names:
            continue
        what = fields.get("o")
        if kind == "line" and what not in LINE_KINDS | BRANCH_KINDS:
            raise ReportError(f"unknown point kind {what!r} at {path.name}:{fields.get('l')}")
        for line in source_list(fields.get("S", "")):
            key = (path.name, line)
            source_lines[key] = max(source_lines.get(key, 0), count)
        if kind == "branch" or what in BRANCH_KINDS:
            key = (path.name, int(fields["l"]), int(fields.get("n", 0)), what)
            branches[key] = branches.get(key, 0) + count

    # Apply the exclusions
    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    excluded = 0
    items = [("line", key, count) for key, count in source_lines.items()]
    items += [("branch", key, count) for key, count in branches.items()]
    for metric, key, count in sorted(items, key=lambda item: (item[1], item[0])):
        name, line = key[0], key[1]
        exclusion = excluded_by(exclusions, name, line)
        if exclusion:
            exclusion["used"] += 1
            excluded += 1
            continue
        unit = unit_of(pathlib.PurePath(name).stem)
        if unit is None:
            raise ReportError(f"{name} belongs to no unit")
        totals[unit][metric][1] += 1
        if count:
            totals[unit][metric][0] += 1
        elif metric == "line":
            missed.append(f"{name}:{line} line")
        else:
            missed.append(f"{name}:{line}:{key[2]} branch {key[3]}")
    for exclusion in exclusions:
        if not exclusion["used"]:
            failures.append(f"exclusion {exclusion['where']} ({exclusion['file']} "
                            f"{exclusion['first']}-{exclusion['last']}) matches no point")

    # Print the figures per unit and in total
    for unit, _ in UNITS:
        if unit not in totals and unit not in OPTIONAL_UNITS:
            failures.append(f"no coverage points of unit {unit}")
    lines = [f"{'unit':8} {'lines':>16} {'branches':>16}"]
    grand = {"line": [0, 0], "branch": [0, 0]}
    order = [unit for unit, _ in UNITS]
    for unit in sorted(totals, key=order.index):
        cells = []
        for metric in ("line", "branch"):
            hit, total = totals[unit][metric]
            cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%")
            if unit in REPORT_ONLY_UNITS:
                continue
            grand[metric][0] += hit
            grand[metric][1] += total
            if percent(hit, total) < args.min:
                failures.append(f"{unit} {metric} coverage {percent(hit, total):.1f}% "
                                f"is below {args.min:.0f}%")
        note = "  (reported only)" if unit in REPORT_ONLY_UNITS else ""
        lines.append(f"{unit:8} {cells[0]:>16} {cells[1]:>16}{note}")
    cells = []
    for metric in ("line", "branch"):
        hit, total = grand[metric]
        cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%")
        if percent(hit, total) < args.min:
            failures.append(f"total {metric} coverage {percent(hit, total):.1f}% "
                            f"is below {args.min:.0f}%")
    lines.append(f"{'total':8} {cells[0]:>16} {cells[1]:>16}")
    lines.append(f"{excluded} lines and branch points excluded by {len(exclusions)} entries "
                 f"of {args.exclusions.name}")
    for text in lines:
        print(f"coverage: {text}")

    # Check the cover points against the test plan
    planned = set(PLAN_NAME_RE.findall(args.plan.read_text(encoding="utf-8")))
    seen = {name.split(".")[0] for name in covers}
    for name in sorted(planned - seen):
        failures.append(f"cover point {name} of the test plan is not in the coverage data")
    for name in sorted(seen - planned):
        failures.append(f"cover point {name} is not in the test plan")
    unhit = sorted(name for name, count in covers.items() if count == 0)
    hit = len(covers) - len(unhit)
    print(f"coverage: {hit} of {len(covers)} cover points hit")
    for name in unhit:
        print(f"coverage: unhit cover point {name}")
        failures.append(f"cover point {name} not hit")

    # Write the full lists
    with open(args.out / "report.txt", "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n\nCover points\n")
        for name in sorted(covers):
            groups_hit = " ".join(sorted(hit_by.get(name, ())))
            handle.write(f"{name} {covers[name]} {groups_hit}\n")
        handle.write("\nMissed RTL points\n")
        handle.write("\n".join(missed) + "\n")
    print(f"coverage: {len(missed)} RTL points missed, listed in {args.out / 'report.txt'}")

    for failure in failures:
        print(f"coverage: FAIL, {failure}")
    if failures:
        return 1
    print("coverage: PASS")
    return 0


def run_name(path):
    return path.name.rsplit(".", 2)[0]


def group_of(run):
    if run.startswith("top-directed-run-"):
        return "top-directed"
    if run.startswith("measure-hot"):
        return "measure-hot"
    if run.startswith("measure-"):
        return "measure"
    return run.removeprefix("test-")


def source_list(text):
    lines = []
    for part in filter(None, text.split(",")):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ReportError(f"unparsed source list {text!r}")
        first = int(match.group(1))
        lines.extend(range(first, int(match.group(2) or first) + 1))
    return lines


def cover_name(fields):
    if fields.get("t") == "covergroup":
        return fields["h"]
    return fields.get("o", "")


if __name__ == "__main__":
    sys.exit(main())
