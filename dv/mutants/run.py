#!/usr/bin/env python3
# ============================================================================
# run.py : applies mutants to copies of rtl/ and runs tests
# ============================================================================
"""Runs the rows of the mutant table against their tests.

Each mutant is applied to its own copy of rtl/ under the output folder and
the named test runs with HN_ROOT pointing at that copy. A failing test kills
the mutant. A build error or a wall-clock time-out is not a kill. Every test
named must pass on the unchanged design: its verdict is taken from the test
runner's results file (--verdicts) when that run had the same sources and
template, and otherwise it is run on an unchanged copy.

    make mutants                       every row
    make mutants-ci                    rows of the units in ci_units.txt
    python3 dv/mutants/run.py ... --ids "M001 M002" --record
"""

import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402  (test list parser)

COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "status"]


def read_table(path):
    header, rows = [], []
    for raw in path.read_text().splitlines():
        if raw.startswith("#") or raw.startswith("id\t") or not raw.strip():
            header.append(raw)
            continue
        rows.append(dict(zip(COLUMNS, raw.split("\t"))))
    return header, rows


def write_table(path, header, rows):
    with path.open("w") as out:
        for raw in header:
            out.write(raw + "\n")
        for row in rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")


def make_copy(root, folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(root / "rtl", folder / "rtl")
    for entry in root.iterdir():
        if entry.name not in ("rtl", "build", ".git") and not (folder / entry.name).exists():
            (folder / entry.name).symlink_to(entry)


def apply(row, folder):
    """Puts the fault in the copy; returns False if the line is gone."""
    path = folder / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(template, test, folder, log, timeout):
    command = run_tests.fill(template, test, folder)
    env = dict(os.environ, HN_ROOT=str(folder))
    with log.open("a") as out:
        out.write(f"$ {command}\n")
        out.flush()
        try:
            result = subprocess.run(["bash", "-c", command], cwd=log.parent, env=env,
                                    stdout=out, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout,
                                    start_new_session=True)
        except subprocess.TimeoutExpired:
            return "timeout"
    return "pass" if result.returncode == 0 else "fail"


def earlier_verdicts(names, tests, args, root):
    """Verdicts of the named tests from a run of the test list on the same
    sources and template. Rows with a random initial state run there with
    another template, so they are left to the baseline."""
    if not args.verdicts:
        return {}
    fingerprint = run_tests.tree_fingerprint(root, args.sim)
    earlier = run_tests.read_results(args.verdicts, fingerprint)
    verdicts = {}
    for name in names:
        if name in earlier and not tests[name]["state_module"]:
            verdict, why = earlier[name]
            if verdict == "PASS":
                verdicts[name] = "pass"
            else:
                verdicts[name] = "timeout" if why.startswith("time-out") else "fail"
    return verdicts


def baselines(names, tests, args, root):
    """Runs every named test on one unchanged copy, unless the test list
    already ran it on the same sources. Tests of one file list and top share
    the compiled testbench, as in make test."""
    verdicts = earlier_verdicts(names, tests, args, root)
    print(f"mutants: {len(verdicts)} of {len(names)} tests of the unchanged design taken "
          f"from {args.verdicts or 'no earlier run'}")
    names = [n for n in names if n not in verdicts]
    if not names:
        return verdicts
    folder = Path(args.out) / "baseline"
    tree = folder / "tree"
    make_copy(root, tree)
    built = []
    for name in names:
        log = folder / name / "build.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        log.write_text("")
        if run(args.build, tests[name], tree, log, args.timeout) == "pass":
            built.append(tests[name])
        else:
            verdicts[name] = "build-error"
    settings = argparse.Namespace(build_dir=str(folder), sim=args.sim, sim_random=args.sim,
                                  sim_cached=args.sim_cached, jobs=args.jobs,
                                  timeout=args.timeout)
    for test, verdict, why, _ in run_tests.run_all(built, settings, tree):
        if verdict == "PASS":
            verdicts[test["name"]] = "pass"
        else:
            verdicts[test["name"]] = "timeout" if why.startswith("time-out") else "fail"
    return verdicts


def mutant(row, test, args, root):
    folder = Path(args.out) / row["id"]
    make_copy(root, folder)
    if not apply(row, folder):
        return row, "line-gone"
    log = folder / "sim.log"
    log.write_text(f"{row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")
    if run(args.build, test, folder, log, args.timeout) != "pass":
        return row, "build-error"
    verdict = run(args.sim, test, folder, log, args.timeout)
    return row, {"fail": "killed", "pass": "survived", "timeout": "timeout"}[verdict]


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--root", default=os.environ.get("HN_ROOT", "."))
    parser.add_argument("--sim", required=True, help="run template, as for run_tests.py")
    parser.add_argument("--build", required=True, help="build-only template")
    parser.add_argument("--sim-cached", default="",
                        help="run template with a {cache} folder, for the runs on the "
                             "unchanged copy")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--verdicts", default="",
                        help="results file of the test runner whose verdicts on the same "
                             "sources stand for the unchanged copy")
    parser.add_argument("--ci-units", help="file naming the units whose rows run")
    parser.add_argument("--ids", default="", help="row ids to run, blank-separated")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per run")
    parser.add_argument("--record", action="store_true", help="write the outcomes into the table")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    table = Path(args.table) if Path(args.table).is_absolute() else root / args.table
    tests_path = Path(args.tests) if Path(args.tests).is_absolute() else root / args.tests
    header, rows = read_table(table)
    tests = {t["name"]: t for t in run_tests.parse_list(tests_path)}

    # A row whose line is gone keeps its reason in the table and is not run
    for row in rows:
        if row["status"].startswith("line-gone:"):
            print(f"LINE-GONE   {row['id']} {row['file']}:{row['line']}  ({row['status'][10:].strip()})")
    # Waived rows and rows proved equivalent by make formal are not run
    selected = [r for r in rows
                if not r["status"].startswith(("waived", "line-gone:", "equivalent:"))]
    if args.ci_units:
        units_path = root / args.ci_units
        units = {u for line in units_path.read_text().splitlines()
                 for u in line.split("#")[0].split()} if units_path.exists() else set()
        if not units:
            print(f"mutants: {args.ci_units} lists no unit, so no mutant runs")
            print("0 killed, 0 survived")
            return 0
        selected = [r for r in selected if r["unit"] in units]
        print(f"mutants: units {' '.join(sorted(units))}, {len(selected)} rows")
    if args.ids.split():
        selected = [r for r in selected if r["id"] in args.ids.split()]
    if not selected:
        print("mutants: no row of the table is selected")
        print("0 killed, 0 survived")
        return 0 if not args.ids.split() else 1

    problems = 0
    for row in selected:
        if row["test"] not in tests:
            print(f"NO-TEST {row['id']} {row['file']}:{row['line']}  (test '{row['test']}')")
            problems += 1
    runnable = [r for r in selected if r["test"] in tests]

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs)
    names = sorted({r["test"] for r in runnable})
    base = baselines(names, tests, args, root) if names else {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, verdict in sorted(base.items()):
            if verdict != "pass":
                print(f"BASELINE-{verdict.upper()} {name}: the test does not pass on the design")
                problems += 1
        runnable = [r for r in runnable if base.get(r["test"]) == "pass"]
        results = list(pool.map(lambda r: mutant(r, tests[r["test"]], args, root), runnable))

    counts = {}
    with (out / "results.tsv").open("w") as report:
        report.write("id\tfile\tline\ttest\toutcome\n")
        for row, outcome in results:
            # A row recorded as survived stays a listed known issue until a
            # test kills it; a row that was killed and now survives fails.
            if outcome == "survived" and row["status"] == "survived":
                outcome = "known-survivor"
            counts[outcome] = counts.get(outcome, 0) + 1
            print(f"{outcome.upper():11} {row['id']} {row['file']}:{row['line']} {row['operator']}"
                  f"  test {row['test']}")
            report.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{row['test']}\t{outcome}\n")
            if args.record:
                row["status"] = "survived" if outcome == "known-survivor" else outcome
    if args.record:
        write_table(table, header, rows)

    problems += counts.get("survived", 0) + counts.get("timeout", 0)
    others = ", ".join(f"{v} {k}" for k, v in sorted(counts.items())
                       if k not in ("killed", "survived", "known-survivor"))
    if counts.get("known-survivor"):
        print(f"{counts['known-survivor']} known survivors, listed in the README known issues")
    if others:
        print(f"not counted: {others}")
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
