#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover-point coverage of the tests
# ============================================================================
"""Line, branch and cover-point coverage of the test list.

Exit status: 0 target met, 1 coverage could not be measured (build, run
harness or merge failure, bad exclusion), 2 a test outside known-fail failed,
3 every test ran but the target was missed."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(HERE.parent))
from run_tests import parse_list  # noqa: E402

EXIT_MET = 0
EXIT_ERROR = 1
EXIT_TEST_FAILED = 2
EXIT_MISSED = 3

TARGET_PERCENT = 90.0
TOP_MODULE = "hn_nvme_fe"
PLAN_COVERS = HERE / "hn_cov_points.sv"
BIND_FILES = [HERE / "hn_cov_points.sv", HERE / "hn_cov_bind.sv"]
MAIN_CPP = HERE / "coverage_main.cpp"

# Verilator's default initial-value mode is --x-initial unique, in which
# the run option picks the values, so rows with a random initial state share
# the build of their file list and top.
RANDOM_RUN = ["+verilator+rand+reset+2"]

VERILATOR_BUILD = [
    "verilator", "--cc", "--exe", "--build", "--timing", "--assert",
    "--coverage-line", "--coverage-user", "-Wno-fatal", "--timescale", "1ns/1ps",
    "--prefix", "Vtop", "-Mdir", "obj", "-o", "sim",
]


# ============================================================================
# File lists
# ============================================================================

def expand_filelist(path, root, seen=None):
    """Source files named by a file list, following nested -f lines."""
    seen = seen if seen is not None else set()
    files = []
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].strip().replace("${HN_ROOT}", str(root))
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f "):
            nested = line[3:].strip()
            if nested not in seen:
                seen.add(nested)
                files += expand_filelist(nested, root, seen)
            continue
        if not line.startswith("-"):
            files.append(Path(line).name)
    return files


def group_name(test):
    return f"{test['top']}_{Path(test['filelist']).stem}"


class Slots:
    """Processor slots shared by the builds and the runs. A waiting build
    goes ahead of every run."""

    def __init__(self, count):
        self.free = count
        self.builds_waiting = 0
        self.condition = threading.Condition()

    def take(self, count, build=False):
        with self.condition:
            if build:
                self.builds_waiting += 1
                self.condition.wait_for(lambda: self.free >= count)
                self.builds_waiting -= 1
            else:
                self.condition.wait_for(lambda: self.free >= count and not self.builds_waiting)
            self.free -= count

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


# ============================================================================
# Build and run
# ============================================================================

def run_logged(command, cwd, log, env, timeout=None):
    with open(log, "w") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        try:
            result = subprocess.run(command, cwd=cwd, env=env, stdout=out,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=timeout, start_new_session=True)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def build(group, tests, args, root, env, slots):
    folder = args.build_dir / "build" / group
    folder.mkdir(parents=True, exist_ok=True)
    filelist = root / tests[0]["filelist"]
    sources = expand_filelist(filelist, root)
    extra = [str(p) for p in BIND_FILES] if f"{TOP_MODULE}.sv" in sources else []
    command = VERILATOR_BUILD + [
        "--build-jobs", str(args.build_jobs), "-f", str(filelist), *extra, str(MAIN_CPP),
        "--top-module", tests[0]["top"],
    ]
    # Every build compiles the same Verilator runtime and main loop, which a
    # compiler cache then compiles once
    if shutil.which("ccache"):
        env = dict(env, OBJCACHE="ccache", CCACHE_DIR=str(args.build_dir / "ccache"))
    slots.take(args.build_jobs, build=True)
    try:
        start = time.monotonic()
        status = run_logged(command, folder, folder / "build.log", env)
    finally:
        slots.give(args.build_jobs)
    binary = folder / "obj" / "sim"
    ok = status == 0 and binary.is_file()
    return group, ok, folder, time.monotonic() - start


def run_test(test, binary, args, env, slots):
    slots.take(1)
    try:
        return run_one(test, binary, args, env)
    finally:
        slots.give(1)


def run_one(test, binary, args, env):
    folder = args.build_dir / "run" / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    if data.exists():
        data.unlink()
    random = RANDOM_RUN if test.get("state_module") else []
    command = [str(binary), f"+verilator+seed+{test['seed']}", *random,
               f"+verilator+coverage+file+{data}", *test["plusargs"]]
    start = time.monotonic()
    status = run_logged(command, folder, folder / "sim.log", env, timeout=args.timeout)
    seconds = time.monotonic() - start
    if status is None:
        verdict, why = "FAIL", f"time-out after {args.timeout} s"
    elif status != 0:
        verdict, why = "FAIL", f"exit {status}"
    else:
        verdict, why = "PASS", ""
    return test, verdict, why, seconds, data if data.is_file() else None


# ============================================================================
# Coverage data
# ============================================================================

def read_points(path):
    """Cover points of a coverage file as dictionaries of their keys."""
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01"):
            if "\x02" in item:
                name, value = item.split("\x02", 1)
                fields[name] = value
        fields["count"] = int(count)
        points.append(fields)
    return points


def read_info(path):
    """Per source file: {line: count} and {(line, block, branch): count}."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for raw in Path(path).read_text().splitlines():
        if raw.startswith("SF:"):
            source = raw[3:]
        elif raw.startswith("DA:") and source:
            number, count = raw[3:].split(",")[:2]
            lines[source][int(number)] = lines[source].get(int(number), 0) + int(count)
        elif raw.startswith("BRDA:") and source:
            number, block, branch, count = raw[5:].split(",")
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = branches[source].get(key, 0) + hits
    return lines, branches


# ============================================================================
# Exclusions
# ============================================================================

class Exclusion:
    """One line of the exclusion file: a file pattern, optionally a line
    range, a quoted source text or a block from one text to the next line
    holding a second text, and its reason."""

    PATTERN = re.compile(r'^(?P<file>\S+?)(?::(?P<first>\d+)(?:-(?P<last>\d+))?)?'
                         r'(?:\s+"(?P<text>[^"]+)"(?:\s+"(?P<end>[^"]+)")?)?'
                         r'\s+#\s*(?P<reason>\S.*)$')

    def __init__(self, text, where):
        match = self.PATTERN.match(text)
        if not match:
            raise ValueError(f"{where}: expected 'file[:first[-last]] [\"text\" [\"end\"]]"
                             "  # reason'")
        self.where = where
        self.file = match["file"]
        self.first = int(match["first"]) if match["first"] else None
        self.last = int(match["last"] or match["first"]) if match["first"] else None
        self.text = match["text"]
        self.end = match["end"]
        self.reason = match["reason"].strip()
        self.used = 0

    def lines(self, relative, source_lines):
        """Line numbers of the file that this exclusion covers, or None."""
        if not fnmatch.fnmatch(relative, self.file):
            return None
        if self.text is not None and self.end is not None:
            covered = set()
            inside = False
            for number, text in enumerate(source_lines, start=1):
                inside = inside or self.text in text
                if inside:
                    covered.add(number)
                    if self.end in text:
                        inside = False
            return covered
        if self.text is not None:
            return {n for n, s in enumerate(source_lines, start=1) if self.text in s}
        if self.first is not None:
            return set(range(self.first, self.last + 1))
        return "all"


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        exclusions.append(Exclusion(text, f"{path.name}:{number}"))
    return exclusions


# ============================================================================
# Report
# ============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(info_path, root, exclusions):
    lines, branches = read_info(info_path)
    rows = []
    rtl = root / "rtl"
    for source in sorted(set(lines) | set(branches)):
        path = Path(source)
        try:
            relative = str(path.resolve().relative_to(root))
        except ValueError:
            continue
        if not path.resolve().is_relative_to(rtl):
            continue
        source_lines = path.read_text().splitlines() if path.is_file() else []
        skipped = set()
        whole = False
        for exclusion in exclusions:
            covered = exclusion.lines(relative, source_lines)
            if covered == "all":
                whole = True
                exclusion.used += 1
            elif covered:
                matched = covered & (set(lines[source]) | {k[0] for k in branches[source]})
                if matched:
                    exclusion.used += 1
                skipped |= covered
        if whole:
            continue
        line_counts = {n: c for n, c in lines[source].items() if n not in skipped}
        branch_counts = {k: c for k, c in branches[source].items() if k[0] not in skipped}
        rows.append({
            "module": path.stem,
            "file": relative,
            "lines": (sum(1 for c in line_counts.values() if c), len(line_counts)),
            "branches": (sum(1 for c in branch_counts.values() if c), len(branch_counts)),
            "missed_lines": sorted(n for n, c in line_counts.items() if not c),
        })
    return rows


def plan_cover_names():
    text = PLAN_COVERS.read_text()
    return re.findall(r"`HN_COVER\(\s*(cov_\w+)", text)


def cover_hits(points):
    """Hit counts of cover properties by (file, name), summed over instances."""
    hits = defaultdict(int)
    for point in points:
        if point.get("t") == "user":
            hits[(point.get("f", ""), point.get("o", ""))] += point["count"]
    return hits


def second_simulator_known(root):
    """Tests listed as failing under Verilator alone, each with its reason."""
    path = Path(root) / "dv" / "coverage" / "verilator_known_fail.txt"
    names = set()
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split("#")[0].split()
            if words:
                names.add(words[0])
    return names


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--root", default=os.environ.get("HN_ROOT", "."))
    parser.add_argument("--build-dir", default="build/cov")
    parser.add_argument("--exclusions", default=str(HERE / "exclusions.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--tests", default="", help="names to run, blank-separated")
    return parser.parse_args()


def main():
    args = parse_args()
    status_file = Path(args.build_dir).resolve() / "exit_status"
    status_file.unlink(missing_ok=True)
    try:
        code = measure(args)
    except SystemExit as stop:
        # The test list parser stops on a malformed list
        print(f"coverage: ERROR {stop.code}")
        code = EXIT_ERROR
    status_file.parent.mkdir(parents=True, exist_ok=True)
    status_file.write_text(f"{code}\n")
    return code


def measure(args):
    root = Path(args.root).resolve()
    args.build_dir = Path(args.build_dir).resolve()
    args.build_dir.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, HN_ROOT=str(root))
    report = []

    def say(text=""):
        print(text, flush=True)
        report.append(text)

    # Test list and exclusions
    list_path = Path(args.list)
    if not list_path.is_absolute():
        list_path = root / list_path
    tests = parse_list(list_path)
    if args.tests.split():
        wanted = set(args.tests.split())
        unknown = wanted - {t["name"] for t in tests}
        if unknown:
            say(f"coverage: ERROR unknown tests: {' '.join(sorted(unknown))}")
            return EXIT_ERROR
        tests = [t for t in tests if t["name"] in wanted]
    if not tests:
        say("coverage: ERROR no tests to run")
        return EXIT_ERROR
    try:
        exclusions = read_exclusions(Path(args.exclusions))
    except (OSError, ValueError) as error:
        print(f"coverage: ERROR exclusion file: {error}")
        return EXIT_ERROR

    # Builds, one for each testbench and file list, largest first. The tests
    # of a testbench start as soon as it is built.
    groups = defaultdict(list)
    for test in tests:
        groups[group_name(test)].append(test)
    order = sorted(groups, key=lambda g: f"{TOP_MODULE}.sv" not in
                   expand_filelist(root / groups[g][0]["filelist"], root))
    args.jobs = max(1, args.jobs)
    args.build_jobs = min(args.jobs, max(2, args.jobs // 2))
    slots = Slots(args.jobs)
    say(f"coverage: building {len(groups)} testbenches")
    say(f"coverage: running {len(tests)} tests")
    broken = []
    results = []
    group_width = max(len(g) for g in groups)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(groups)) as builds, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runs:
        building = {builds.submit(build, g, groups[g], args, root, env, slots) for g in order}
        running = set()
        while building or running:
            done, _ = concurrent.futures.wait(
                building | running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                if future in running:
                    running.discard(future)
                    results.append(future.result())
                    continue
                building.discard(future)
                group, ok, folder, seconds = future.result()
                say(f"  build {'ok    ' if ok else 'FAILED'} {group:{group_width}} "
                    f"{seconds:6.1f} s  {folder / 'build.log'}")
                if not ok:
                    broken.append(group)
                    results += [(t, "FAIL", "testbench did not build", 0.0, None)
                                for t in groups[group]]
                    continue
                binary = folder / "obj" / "sim"
                running |= {runs.submit(run_test, t, binary, args, env, slots)
                            for t in groups[group]}
    results.sort(key=lambda r: [t["name"] for t in tests].index(r[0]["name"]))

    failed = []
    no_data = []
    width = max(len(t["name"]) for t in tests)
    second_sim = second_simulator_known(root)
    for test, verdict, why, seconds, data in results:
        if test["name"] in second_sim:
            test["known_fail"] = True
        mark = "KNOWN-FAIL " if test["known_fail"] else ""
        note = f"  ({why})" if why else ""
        if data is None:
            no_data.append(test["name"])
            note += "  (no coverage data)"
        say(f"  {mark}{verdict:4} {test['name']:{width}} {seconds:7.1f} s{note}")
        if verdict != "PASS" and not test["known_fail"]:
            failed.append(test["name"])

    fixed = [r[0]["name"] for r in results if r[0]["known_fail"] and r[1] == "PASS"]
    if fixed:
        say(f"  known-fail tests that passed: {' '.join(fixed)}")

    datas = [str(r[4]) for r in results if r[4] is not None]
    if not datas:
        say("coverage: ERROR no test wrote coverage data")
        return EXIT_ERROR

    # Merge
    merged = args.build_dir / "merged.dat"
    info = args.build_dir / "merged.info"
    annotated = args.build_dir / "annotated"
    status = run_logged(["verilator_coverage", "--write", str(merged), "--write-info", str(info),
                         *datas], args.build_dir, args.build_dir / "merge.log", env)
    if status != 0 or not info.is_file():
        say(f"coverage: ERROR merge failed, see {args.build_dir / 'merge.log'}")
        return EXIT_ERROR
    run_logged(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                str(merged)], args.build_dir, args.build_dir / "annotate.log", env)

    # Line and branch figures
    rows = summarize(info, root, exclusions)
    say()
    say(f"{'Module':28} {'Lines':>18} {'Branches':>18}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for row in rows:
        (lh, lt), (bh, bt) = row["lines"], row["branches"]
        total_lines[0] += lh
        total_lines[1] += lt
        total_branches[0] += bh
        total_branches[1] += bt
        say(f"{row['module']:28} {lh:6}/{lt:<6} {percent(lh, lt):5.1f}% "
            f"{bh:6}/{bt:<6} {percent(bh, bt):5.1f}%")
    line_figure = percent(*total_lines)
    branch_figure = percent(*total_branches)
    say(f"{'overall':28} {total_lines[0]:6}/{total_lines[1]:<6} {line_figure:5.1f}% "
        f"{total_branches[0]:6}/{total_branches[1]:<6} {branch_figure:5.1f}%")

    stale = [e for e in exclusions if not e.used]
    say()
    say(f"exclusions: {len(exclusions)} in {Path(args.exclusions).name}"
        + (f", {len(stale)} match nothing" if stale else ""))
    for exclusion in stale:
        say(f"  STALE {exclusion.where}: {exclusion.file} matches no coverage point")

    # Test-plan cover points
    hits = cover_hits(read_points(merged))
    per_test = {}
    for test, _, _, _, data in results:
        if data is not None:
            per_test[test["name"]] = cover_hits(read_points(data))
    plan = plan_cover_names()
    say()
    say(f"test-plan cover points ({PLAN_COVERS.name})")
    missing_points = []
    missed_covers = []
    for name in plan:
        key = (str(PLAN_COVERS), name)
        if key not in hits:
            missing_points.append(name)
            say(f"  ABSENT {name}")
            continue
        count = hits[key]
        tests_hit = [t for t, h in per_test.items() if h.get(key, 0)]
        if count:
            say(f"  hit    {name:44} {count:8}  {' '.join(tests_hit)}")
        else:
            missed_covers.append(name)
            say(f"  MISSED {name}")
    rtl = str(root / "rtl") + os.sep
    rtl_covers = sorted(k for k in hits if k[0].startswith(rtl))
    rtl_hit = sum(1 for k in rtl_covers if hits[k])
    say(f"design cover points: {rtl_hit} of {len(rtl_covers)} hit (not part of the target)")
    for key in rtl_covers:
        if not hits[key]:
            say(f"  MISSED {Path(key[0]).name}:{key[1]}")

    # Verdict
    plan_hit = len(plan) - len(missed_covers) - len(missing_points)
    say()
    say(f"line coverage      {line_figure:5.1f}%  (target {TARGET_PERCENT:.0f}%)")
    say(f"branch coverage    {branch_figure:5.1f}%  (target {TARGET_PERCENT:.0f}%)")
    say(f"plan cover points  {plan_hit} of {len(plan)} hit  (target all)")
    subset = bool(args.tests.split())
    if subset:
        say("note: run on a subset of the test list")

    code = EXIT_MET
    if line_figure < TARGET_PERCENT or branch_figure < TARGET_PERCENT or missed_covers:
        code = EXIT_MISSED
        say(f"coverage: MISSED lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
            f"cover points {plan_hit}/{len(plan)}, target {TARGET_PERCENT:.0f}% and all")
    else:
        say("coverage: target met")
    if failed:
        code = EXIT_TEST_FAILED
        say(f"coverage: FAILED tests outside known-fail: {' '.join(failed)}")
    if subset:
        # A subset leaves parts of the design and the exclusions untouched
        missing_points = []
        stale = []
    if broken or no_data or missing_points or stale:
        code = EXIT_ERROR
        if broken:
            say(f"coverage: ERROR testbenches that did not build: {' '.join(broken)}")
        if no_data:
            say(f"coverage: ERROR tests without coverage data: {' '.join(no_data)}")
        if missing_points:
            say(f"coverage: ERROR cover points not in the data: {' '.join(missing_points)}")
        if stale:
            say("coverage: ERROR exclusions that match nothing")
    say(f"coverage: exit {code}")
    (args.build_dir / "summary.txt").write_text("\n".join(report) + "\n")
    return code


if __name__ == "__main__":
    sys.exit(main())
