#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the tests of tests.txt
# ============================================================================
"""Runs every test of a test list, each in its own build folder.

Rows with the same file list and top share one compiled testbench when a
template with {cache} is given: the first row of each group compiles into
the group's cache, and every other row runs from its own copy of it."""

import argparse
import concurrent.futures
import hashlib
import os
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

KNOWN_FAIL = "known-fail"

# Option words between the seed and the plusargs
RANDOM_STATE = "random-state"

# Plusarg that fills the RAM macro models with random content at time zero
RAM_RANDOM_PLUSARG = "+HN_RAM_RANDOM"

# Verdicts of the last run, read back by the mutant runner
RESULTS_FILE = "results.tsv"
SOURCE_FOLDERS = ("rtl", "dv", "include")


def parse_list(path):
    tests = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text, _, reason = raw.partition("#")
        words = text.split()
        if not words:
            continue
        known_fail = words[0] == KNOWN_FAIL
        if known_fail:
            words = words[1:]
        if len(words) < 4 or not words[3].isdigit():
            sys.exit(f"{path}:{number}: expected 'name filelist top seed [options] [plusargs]'")
        state_module = ""
        rest = words[4:]
        while rest and not rest[0].startswith("+"):
            option, _, value = rest.pop(0).partition("=")
            if option != RANDOM_STATE or not value:
                sys.exit(f"{path}:{number}: unknown option '{option}', "
                         f"expected {RANDOM_STATE}=MODULE")
            state_module = value
        tests.append({
            "name": words[0],
            "filelist": words[1],
            "top": words[2],
            "seed": words[3],
            "state_module": state_module,
            "plusargs": rest + ([RAM_RANDOM_PLUSARG] if state_module else []),
            "known_fail": known_fail,
            "reason": reason.strip(),
        })
    names = [t["name"] for t in tests]
    doubles = {n for n in names if names.count(n) > 1}
    if doubles:
        sys.exit(f"{path}: test names used twice: {' '.join(sorted(doubles))}")
    return tests


def fill(template, test, root, cache=""):
    filelist = test["filelist"]
    if not os.path.isabs(filelist):
        filelist = str(root / filelist)
    return template.format(
        filelist=shlex.quote(filelist),
        top=test["top"],
        seed=test["seed"],
        state_module=test.get("state_module", ""),
        plusargs=" ".join(shlex.quote(p) for p in test["plusargs"]),
        cache=shlex.quote(str(cache)),
    )


# ============================================================================
# Shared builds
# ============================================================================

def group_name(test):
    """Rows that can share one compiled testbench, or None."""
    if test["state_module"]:
        return None
    return f"{test['top']}_{Path(test['filelist']).stem}"


def groups_of(tests, args):
    groups = {}
    if not args.sim_cached:
        return groups
    for test in tests:
        group = group_name(test)
        if group is not None:
            groups.setdefault(group, []).append(test)
    return {g: members for g, members in groups.items() if len(members) > 1}


# ============================================================================
# Verdicts
# ============================================================================

def tree_fingerprint(root, template):
    """Hash of the run template and of every source a run can read."""
    digest = hashlib.sha256(template.encode())
    for folder in SOURCE_FOLDERS:
        for path in sorted((Path(root) / folder).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(root)).encode() + b"\0")
                digest.update(path.read_bytes() + b"\0")
    return digest.hexdigest()


def write_results(path, fingerprint, rows):
    with Path(path).open("w") as out:
        out.write(f"tree\t{fingerprint}\n")
        for test, verdict, why in rows:
            mode = "random" if test["state_module"] else "plain"
            out.write(f"{test['name']}\t{mode}\t{verdict}\t{why}\n")


def read_results(path, fingerprint):
    """Verdicts of plain rows from a results file of the same tree and
    template, or an empty dictionary."""
    path = Path(path)
    if not path.is_file():
        return {}
    lines = path.read_text().splitlines()
    if not lines or lines[0] != f"tree\t{fingerprint}":
        return {}
    verdicts = {}
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) != 4:
            return {}
        name, mode, verdict, why = fields
        if mode == "plain":
            verdicts[name] = (verdict, why)
    return verdicts


# ============================================================================
# Runs
# ============================================================================

def run_one(test, args, root, group=None, leader=False):
    # Every run starts in its own folder, so a relative cache path would miss
    build_dir = Path(args.build_dir).resolve()
    folder = build_dir / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "sim.log"
    env = dict(os.environ, HN_ROOT=str(root))
    start = time.monotonic()
    filelist = Path(fill("{filelist}", test, root).strip("'"))
    if not filelist.is_file():
        log.write_text(f"missing file list {filelist}\n")
        return test, "FAIL", "missing file list", 0.0
    template = args.sim
    cache = ""
    if test["state_module"]:
        template = args.sim_random
        if not template:
            log.write_text("no command template for a random initial state (--sim-random)\n")
            return test, "FAIL", "no random-state template", 0.0
    elif group is not None:
        # The simulator updates its cache while it runs, so a cache is never
        # shared by two runs. The group's cache is left as its first row
        # finished, and every later row runs from a copy of that.
        template = args.sim_cached
        shared = build_dir / ".cache" / group
        if leader:
            shutil.rmtree(shared, ignore_errors=True)
            shared.mkdir(parents=True)
            cache = shared
        else:
            cache = folder / "cache"
            shutil.rmtree(cache, ignore_errors=True)
            if shared.is_dir():
                shutil.copytree(shared, cache)
    command = fill(template, test, root, cache)
    try:
        with log.open("w") as out:
            out.write(f"$ {command}\n")
            out.flush()
            try:
                result = subprocess.run(
                    ["bash", "-c", command], cwd=folder, env=env, stdout=out,
                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                    timeout=args.timeout, start_new_session=True)
            except subprocess.TimeoutExpired:
                return test, "FAIL", f"time-out after {args.timeout} s", time.monotonic() - start
    finally:
        if cache and not leader:
            shutil.rmtree(cache, ignore_errors=True)
    seconds = time.monotonic() - start
    if result.returncode != 0:
        return test, "FAIL", f"exit {result.returncode}", seconds
    return test, "PASS", "", seconds


def run_all(tests, args, root):
    """Yields the result of every test as it ends. The first row of each
    group runs ahead of the others of its group."""
    groups = groups_of(tests, args)
    group_of = {t["name"]: g for g, members in groups.items() for t in members}
    leaders = {members[0]["name"] for members in groups.values()}
    waiting = {g: members[1:] for g, members in groups.items()}
    ready = [t for t in tests if t["name"] in leaders]
    ready += [t for t in tests if t["name"] not in group_of]

    jobs = max(1, min(args.jobs, len(tests)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        running = set()

        def start(test):
            group = group_of.get(test["name"])
            running.add(pool.submit(run_one, test, args, root, group,
                                    test["name"] in leaders))

        for test in ready:
            start(test)
        while running:
            done, _ = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                running.discard(future)
                test = future.result()[0]
                if test["name"] in leaders:
                    for follower in waiting.pop(group_of[test["name"]]):
                        start(follower)
                yield future.result()


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--sim", required=True,
                        help="command template with {filelist} {top} {seed} {plusargs}")
    parser.add_argument("--sim-random", default="",
                        help="template for rows with a random initial state, which may also "
                             "use {state_module}")
    parser.add_argument("--sim-cached", default="",
                        help="template for rows that share a compiled testbench, with the "
                             "cache folder as {cache}")
    parser.add_argument("--root", default=os.environ.get("HN_ROOT", "."))
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--tests", default="", help="names to run, blank-separated")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    list_path = Path(args.list)
    if not list_path.is_absolute():
        list_path = root / list_path
    tests = parse_list(list_path)
    if args.tests.split():
        wanted = args.tests.split()
        unknown = [n for n in wanted if n not in {t["name"] for t in tests}]
        if unknown:
            sys.exit(f"unknown tests: {' '.join(unknown)}")
        tests = [t for t in tests if t["name"] in wanted]
    if not tests:
        sys.exit("no tests to run")

    results = Path(args.build_dir) / RESULTS_FILE
    results.unlink(missing_ok=True)
    results.parent.mkdir(parents=True, exist_ok=True)
    fingerprint = tree_fingerprint(root, args.sim)
    verdicts = []

    passed = failed = known = 0
    fixed = []
    width = max(len(t["name"]) for t in tests)
    for test, verdict, why, seconds in run_all(tests, args, root):
        verdicts.append((test, verdict, why))
        log = Path(args.build_dir) / test["name"] / "sim.log"
        note = f"  ({why})" if why else ""
        if test["known_fail"]:
            known += 1
            if verdict == "PASS":
                fixed.append(test["name"])
            print(f"KNOWN-FAIL {verdict:4} {test['name']:{width}}  {seconds:6.1f} s{note}"
                  f"  # {test['reason']}", flush=True)
            continue
        print(f"{verdict} {test['name']:{width}}  {seconds:6.1f} s{note}  {log}", flush=True)
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1

    # Verdicts stand for a tree only if no source changed while the tests ran
    if tree_fingerprint(root, args.sim) == fingerprint:
        write_results(results, fingerprint, verdicts)
    else:
        print("sources changed during the run, so its verdicts are not kept for the mutants")

    if known:
        print(f"{known} known-fail tests run, not counted")
    if fixed:
        print(f"known-fail tests that passed (their marker can go): {' '.join(sorted(fixed))}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
