#!/usr/bin/env python3
# Feshie-EMB regression runner

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass, field

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
GENERATOR = os.path.join(ROOT, "dv", "model", "fsh_gen.py")
CASES = os.path.join(ROOT, "dv", "tests", "cases")

sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import fsh_gen  # noqa: E402

TARGET = 0.99
GEN_TIMEOUT = 600
JOB_MISS = re.compile(r"^MISS job (\d+) ")
ERROR_COUNT = re.compile(r"^FAIL top .*: (\d+) errors")


@dataclass
class Run:
    build: str
    kind: str
    name: str
    seed: int = 0
    jobs: int = 0
    misses: dict = field(default_factory=dict)
    seconds: float = 0.0
    started: str = ""

    @property
    def label(self):
        if self.kind == "random":
            return f"{self.build} seed {self.seed}"
        return f"{self.build} case {self.name} seed {self.seed}"

    def miss_all(self, reason):
        """Count every job of the run as missed, and a run of unknown size as one job."""
        self.jobs = max(self.jobs, 1)
        for job in range(self.jobs):
            self.misses.setdefault(job, reason)


class Tee:
    """Progress on the console and in the regression log."""

    def __init__(self, path):
        self.log = open(path, "w")

    def __call__(self, text):
        print(text, flush=True)
        self.log.write(text + "\n")
        self.log.flush()


def parse_seeds(text):
    seeds = []
    for part in text.replace(",", " ").split():
        if "-" in part:
            low, high = part.split("-")
            seeds += range(int(low), int(high) + 1)
        else:
            seeds.append(int(part))
    return seeds


def directed_jobs(name, build):
    """Jobs a directed case runs on a build, counted without the generator's output."""
    with open(os.path.join(CASES, name + ".json")) as f:
        case = json.load(f)
    return len([job for job in fsh_gen.expand_jobs(case["jobs"]) if build in job.get("builds", [build])])


def read_config(case_dir):
    config = {}
    with open(os.path.join(case_dir, "config.txt")) as f:
        for line in f:
            words = line.split()
            if words and words[0] in ("seed", "ring"):
                config[words[0]] = words[1:]
    return int(config["seed"][0]), int(config["ring"][2])


def is_error(line):
    return line.startswith(("ERROR", "%Error")) or "%Fatal" in line or "Assertion failed" in line


def judge(run, text, code):
    """Misses of a finished simulation, job by job. Anything not attributable to one job
    counts against every job of the run."""
    lines = text.splitlines()
    ends = [k for k, line in enumerate(lines) if line.startswith(("PASS top", "FAIL top"))]
    if not ends:
        errors = [line for line in lines if is_error(line)] or lines[-1:] or ["no output"]
        run.miss_all(f"exit {code} without a verdict: {errors[0]}")
        return

    # The simulator's own lines after a failing verdict come from its $fatal
    verdict = lines[ends[-1]]
    body = lines[:ends[-1]]
    errors = [line for line in body if is_error(line)]
    misses = [line for line in body if line.startswith("MISS")]
    if verdict.startswith("PASS"):
        if code != 0 or errors or misses:
            run.miss_all(f"{verdict} with exit {code}: {(errors + misses + [''])[0]}")
        return
    if errors:
        run.miss_all(errors[0])
        return
    count = ERROR_COUNT.match(verdict)
    if not count or int(count.group(1)) != len(misses) or code == 0:
        run.miss_all(f"{verdict}, exit {code}, {len(misses)} miss lines printed")
        return
    for line in misses:
        match = JOB_MISS.match(line)
        if match and int(match.group(1)) < run.jobs:
            run.misses.setdefault(int(match.group(1)), line)
        else:
            run.miss_all(line)


def execute(args, run):
    """Generate one case, simulate it and record its misses."""
    run.started = time.strftime("%Y-%m-%d %H:%M:%S")
    begin = time.monotonic()
    case_dir = os.path.join(args.dir, run.build, run.name)
    shutil.rmtree(case_dir, ignore_errors=True)
    os.makedirs(case_dir)
    try:
        execute_case(args, run, case_dir)
    except Exception as err:  # a broken run is a miss, whatever broke
        run.miss_all(f"runner error: {type(err).__name__}: {err}")
    run.seconds = time.monotonic() - begin
    return run


def execute_case(args, run, case_dir):
    # Generate
    if run.kind == "random":
        run.jobs = fsh_gen.random_job_count(run.seed, args.case_jobs, not args.plain)
        source = ["--random", str(run.seed), "--jobs", str(args.case_jobs), "--budget-beats", str(args.budget)]
        if not args.plain:
            source.append("--scenarios")
        if args.backward:
            source.append("--backward")
    else:
        run.jobs = directed_jobs(run.name, run.build)
        source = ["--case", os.path.join(CASES, run.name + ".json")]
    command = [args.python, GENERATOR, *source, "--build", run.build, "--out", case_dir]
    with open(os.path.join(case_dir, "gen.log"), "w") as log:
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=GEN_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            run.miss_all(f"generator time-out after {GEN_TIMEOUT} s")
            return
    if code != 0:
        with open(os.path.join(case_dir, "gen.log")) as log:
            last = (log.read().strip().splitlines() or ["no output"])[-1]
        run.miss_all(f"generator failed: {last}")
        return
    seed, jobs = read_config(case_dir)
    run.seed = seed

    # The generator draws the backward jobs of a random case from the jobs it
    # already holds, so only the case can tell how many there are
    if run.kind == "random" and args.backward:
        run.jobs = jobs
    if jobs != run.jobs:
        run.miss_all(f"generator wrote {jobs} jobs, expected {run.jobs}")
        return

    # Simulate
    build_dir = os.path.join(args.dir, run.build)
    try:
        with open(os.path.join(build_dir, "build.rc")) as f:
            built = f.read().strip() == "0"
    except OSError:
        built = False
    if not built:
        run.miss_all(f"no testbench build, see {os.path.join(build_dir, 'build.log')}")
        return
    with open(os.path.join(case_dir, "plusargs.txt")) as f:
        plusargs = f.read().split()
    command = [os.path.join(build_dir, "obj", "tb_top"), *args.sim_args, f"+verilator+seed+{seed}",
               f"+case={case_dir}", *plusargs]

    # Flush every line, so a run that times out still shows how far it got
    if shutil.which("stdbuf"):
        command = ["stdbuf", "-oL", *command]
    log_path = os.path.join(case_dir, "run.log")
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            run.miss_all(f"time-out after {args.timeout} s")
            return
    with open(log_path, errors="replace") as log:
        judge(run, log.read(), code)


def coverage(args, runs, build):
    """What the random cases of a build held, counted from their descriptions and summaries."""
    counts = {}

    def count(name, step=1):
        counts[name] = counts.get(name, 0) + step

    spec = fsh_gen.fm.BUILDS[build]
    for run in runs:
        case_dir = os.path.join(args.dir, build, run.name)
        try:
            with open(os.path.join(case_dir, "case.json")) as f:
                case = json.load(f)
            with open(os.path.join(case_dir, "summary.txt")) as f:
                for line in f:
                    count(f"first error {line.split(' first ')[1].split()[0]}")
        except (OSError, ValueError, IndexError):
            continue
        count("reset in mid-traffic", bool(case.get("reset_mid")))
        count("ring wraps", int(case.get("ring_size", len(case["jobs"]) + 1) <= len(case["jobs"])))
        count("slots reused", int(case.get("ring_size", len(case["jobs"]) + 1) < len(case["jobs"])))
        for name in case.get("checks", []):
            count(f"check {name}")
        count("stray R beats", case.get("stray", {}).get("r", 0))
        count("stray B responses", case.get("stray", {}).get("b", 0))
        for job in case["jobs"]:
            if job.get("kind", "gather") != "gather":
                count(f"{job['kind']} jobs")
                count("pin and unpin list entries", len(job.get("entries", [])))
                count("pin list read errors", len(job.get("list_errors", [])))
                count("pin row read errors", len(job.get("row_errors", [])))
                count("pin entries that fill a set", sum(isinstance(e["row"], dict) for e in job.get("entries", [])))
                continue
            count("gathers with flags[6]", int(job.get("hot", False)))
            features = len(job["tables"]) + 1
            count(f"mode {job.get('mode', 'sum')}")
            count(f"values {job.get('values', case.get('values', 'normal'))}")
            for flag in ("idx64", "out_bf16", "dense_first", "dense_bf16"):
                count(flag, int(job.get(flag, False)))
            if features % spec.array_n == 0:
                count("F multiple of N")
            elif features % spec.array_n == 1:
                count("F multiple of N plus one")
            else:
                count("F other")
            count("F = F_MAX", int(features == spec.f_max))
            count("D = D_MAX", int(job["dim"] == spec.d_max))
            count("D = 16", int(job["dim"] == 16))
            count("jobs with FP8 tables", int(any(t.get("format", "fp32").startswith("fp8") for t in job["tables"])))
            for tspec in job["tables"]:
                count(f"table {tspec.get('format', 'fp32')}")
                count("FP8 tables of all 256 codes", int(tspec.get("values") == "codes"))
                count("empty bags", sum(1 for bag in tspec.get("bags", []) if not bag))
                count("bags of 100 rows or more", sum(1 for bag in tspec.get("bags", []) if len(bag) >= 100))
                count("decreasing or out-of-range offsets", int("offsets" in tspec))
                count("bad table entries", int(bool(set(tspec.get("entry", {})) - {"weight_addr"})))
                count("unused weight addresses", int("weight_addr" in tspec.get("entry", {}) and job.get("mode", "sum") != "wsum"))
            count("bad descriptors", int("desc" in job))
            for item in job.get("errors", []):
                count(f"{item.get('resp', 'slverr')} on {item['kind']}")
            count("delayed rows", len(job.get("delays", [])))
            if "ecc" in job:
                flips = "double" if len(job["ecc"]["bits"]) == 2 else "single"
                where = "dense" if job["ecc"]["feature"] == 0 else "table"
                count(f"ECC {flips} flips on a {where} vector")
    return counts


def job_kinds(args, runs, build):
    """Jobs of each kind in the cases of a build, and the gathers that the model gives cache
    hits, counted from the generator's summaries."""
    counts = {"gather": 0, "gathers with hits": 0, "pin": 0, "unpin": 0, "unpin_all": 0,
              "backward": 0, "unreadable descriptors": 0, "unparsed lines": 0}
    for run in runs:
        try:
            with open(os.path.join(args.dir, build, run.name, "summary.txt")) as f:
                lines = f.read().splitlines()
        except OSError:
            continue
        for line in lines:
            words = line.split()
            if len(words) < 5:
                counts["unparsed lines"] += 1
            elif words[4] == "B" and "hits" in words[:-1]:
                counts["gather"] += 1
                counts["gathers with hits"] += int(int(words[words.index("hits") + 1]) > 0)
            elif words[4] in ("pin", "unpin", "unpin_all", "backward"):
                counts[words[4]] += 1
            elif words[4] == "descriptor":
                counts["unreadable descriptors"] += 1
            else:
                counts["unparsed lines"] += 1
    return counts


def tree_state():
    try:
        head = subprocess.run(["git", "-C", ROOT, "rev-parse", "--short", "HEAD"], capture_output=True, text=True,
                              timeout=30).stdout.strip()
        changed = subprocess.run(["git", "-C", ROOT, "status", "--porcelain", "--untracked-files=no"],
                                 capture_output=True, text=True, timeout=30).stdout.splitlines()
        return f"commit {head or 'unknown'} with {len(changed)} modified files"
    except (OSError, subprocess.SubprocessError):
        return "no git tree"


def main():
    parser = argparse.ArgumentParser(description="Run seeded random and directed jobs and score them job by job")
    parser.add_argument("--dir", required=True, help="regression build folder, holding one folder per build")
    parser.add_argument("--builds", nargs="+", required=True)
    parser.add_argument("--seeds", default="1-160", help="random seeds, as a list or ranges such as 1-50")
    parser.add_argument("--case", action="append", default=[], metavar="BUILD/NAME", help="directed case on a build")
    parser.add_argument("--case-jobs", type=int, default=6, help="jobs in a random case")
    parser.add_argument("--budget", type=int, default=12000, help="row beats gathered in a random case")
    parser.add_argument("--plain", action="store_true",
                        help="random cases of jobs only, without ring wrap, STOP, a full completion queue, "
                             "stray responses or ECC injection")
    parser.add_argument("--backward", action="store_true", help="put backward jobs among the jobs of random cases")
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds one simulation may take")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--sim-arg", dest="sim_args", action="append", default=[])
    args = parser.parse_args()

    os.makedirs(args.dir, exist_ok=True)
    say = Tee(os.path.join(args.dir, "regress.log"))
    runs = [Run(build, "random", f"random_{seed}", seed=seed) for build in args.builds
            for seed in parse_seeds(args.seeds)]
    for item in args.case:
        build, name = item.split("/")
        if build in args.builds:
            runs.append(Run(build, "directed", name))
    say(f"regress: {len(runs)} runs on the {', '.join(args.builds)} builds, {args.parallel} at a time, "
        f"tree at {tree_state()}, {time.strftime('%Y-%m-%d %H:%M:%S')}")

    # Run, reporting each case as it finishes
    done = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        for run in concurrent.futures.as_completed([pool.submit(execute, args, run) for run in runs]):
            run = run.result()
            done.append(run)
            say(f"regress: [{len(done)}/{len(runs)}] {run.label}: {run.jobs - len(run.misses)} of {run.jobs} "
                f"jobs bit-exact, {run.seconds:.0f} s")
            for job in sorted(run.misses):
                say(f"regress: MISS {run.label} job {job} (run started {run.started}): {run.misses[job]}")

    # Results file and summary
    with open(os.path.join(args.dir, "results.tsv"), "w") as f:
        f.write("build\tkind\tcase\tseed\tjobs\tmatched\tseconds\tstarted\tfirst miss\n")
        for run in sorted(done, key=lambda r: (r.build, r.kind, r.seed, r.name)):
            first = run.misses[min(run.misses)] if run.misses else ""
            f.write(f"{run.build}\t{run.kind}\t{run.name}\t{run.seed}\t{run.jobs}\t{run.jobs - len(run.misses)}\t"
                    f"{run.seconds:.0f}\t{run.started}\t{first}\n")
    say(f"regress: tree at {tree_state()}, {time.strftime('%Y-%m-%d %H:%M:%S')}")
    say("regress: every miss, by build, case and job")
    for run in sorted(done, key=lambda r: (r.build, r.kind, r.seed, r.name)):
        for job in sorted(run.misses):
            say(f"regress: MISS {run.label} job {job}: {run.misses[job]}")
    if not any(run.misses for run in done):
        say("regress: no miss")
    for build in args.builds:
        counts = coverage(args, [r for r in done if r.build == build and r.kind == "random"], build)
        say(f"regress: {build} random cases held " + ", ".join(f"{name} {counts[name]}" for name in sorted(counts)))
    for build in args.builds:
        for kind in ("random", "directed"):
            counts = job_kinds(args, [r for r in done if r.build == build and r.kind == kind], build)
            say(f"regress: {build} {kind} cases held " + ", ".join(f"{name} {counts[name]}" for name in counts))
    say(f"regress: {'build':8} {'kind':9} {'jobs':>6} {'matched':>8} {'share':>8}")
    below = []
    for build in args.builds:
        for kind in ("random", "directed", "all"):
            chosen = [r for r in done if r.build == build and kind in (r.kind, "all")]
            jobs = sum(r.jobs for r in chosen)
            matched = sum(r.jobs - len(r.misses) for r in chosen)
            share = matched / jobs if jobs else 0.0
            say(f"regress: {build:8} {kind:9} {jobs:6} {matched:8} {100 * share:7.2f}%")
            if kind == "all" and (jobs == 0 or share < TARGET):
                below.append(build)
    if below:
        say(f"FAIL regress: below {100 * TARGET:.0f}% of jobs bit-exact on the {', '.join(below)} builds")
        sys.exit(1)
    say(f"PASS regress: at least {100 * TARGET:.0f}% of jobs bit-exact on every build")


if __name__ == "__main__":
    main()
