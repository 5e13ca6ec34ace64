#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : per-unit layout and sign-off table
# ============================================================================
"""Print the layout table of the units of UNITS_FILE from BUILD/UNIT.

Reads status.txt of pnr.sh, cells.rpt of gatesyn, and the flow's
signoff.txt and 5_route_drc.rpt. Exits 2 when a file, a field or a line
cannot be read, naming it, and 1 when a unit misses its sign-off. A unit
whose source stamp differs from the stamp of the tree at --root is stale,
which fails its sign-off.
"""

import argparse
import os
import re
import sys
from pathlib import Path

from source_stamp import StampError, stamp

SIGNOFF_FIELDS = ("cells", "macros", "area", "signal_nets", "unrouted_nets",
                  "setup_slack_WC", "setup_violations_WC",
                  "hold_slack_BC", "hold_violations_BC",
                  "recovery_slack_WC", "recovery_violations_WC",
                  "removal_slack_BC", "removal_violations_BC")

REAL_FIELDS = ("area", "setup_slack_WC", "hold_slack_BC", "recovery_slack_WC",
               "removal_slack_BC")

CHECKS = ("setup", "hold", "recovery", "removal")

COLUMNS = ("Unit", "Build", "Synth cells", "Layout cells", "Area (um2)",
           "Macros", "Setup WC (ps)", "Hold BC (ps)", "Recovery WC (ps)",
           "Removal BC (ps)", "DRC", "Routed", "Equivalence", "Sign-off")


class Missing(Exception):
    pass


def read_units(path):
    """Parameters and netlist test of each unit."""
    units = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 3:
            raise Missing(f"{path}:{number}: expected UNIT PARAMS TEST")
        params = [] if fields[1] == "-" else fields[1].split(",")
        units[fields[0]] = (params, None if fields[2] == "-" else fields[2])
    return units


def stale_files(folder, digests):
    """Files whose digest differs from sources.txt, or None without it."""
    path = folder / "sources.txt"
    if not path.is_file():
        return None
    recorded = dict(reversed(line.split(None, 1)) for line in path.read_text().splitlines()
                    if line.strip())
    names = sorted(set(recorded) | set(digests))
    return [name for name in names if recorded.get(name) != digests.get(name)]


def source_state(root, folder, unit, params, status, status_path):
    if "sources" not in status:
        raise Missing(f"{status_path}: no sources line")
    try:
        current, digests = stamp(root, unit, [f"-G{value}" for value in params])
    except (StampError, OSError) as error:
        raise Missing(f"source stamp of {unit}: {error}") from None
    if status["sources"] == current:
        return None
    changed = stale_files(folder, digests)
    if changed is None:
        return "stamp differs"
    if not changed:
        return "parameters differ"
    return "changed " + " ".join(changed)


def read_pairs(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    pairs = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        key, _, value = line.partition(" ")
        if not value:
            raise Missing(f"{path}:{number}: cannot parse '{line}'")
        pairs[key] = value.strip()
    return pairs


def synth_cells(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    for line in path.read_text().splitlines():
        match = re.match(r"\s*(\d+)\s+[\d.]+\s+cells\s*$", line)
        if match:
            return int(match.group(1))
    raise Missing(f"{path}: no cell total line")


def drc_count(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    text = path.read_text()
    count = len(re.findall(r"^\s*violation type:", text, re.M))
    if count == 0 and text.strip():
        raise Missing(f"{path}: text without a violation line")
    return count


def number(pairs, key, source, kind=float):
    if key not in pairs:
        raise Missing(f"{source}: no '{key}' line")
    try:
        return kind(pairs[key])
    except ValueError:
        raise Missing(f"{source}: cannot parse '{key} {pairs[key]}'") from None


def short_verdict(text):
    match = re.search(r"Verdict: ([A-Z][A-Z ]*[A-Z]) \(exit (\d+)\)", text)
    if match:
        return f"{match.group(1).lower()} (exit {match.group(2)})"
    return text


def unit_row(build_dir, root, unit, params, netlist_test):
    folder = build_dir / unit
    status_path = folder / "status.txt"
    status = read_pairs(status_path)
    stale = source_state(root, folder, unit, params, status, status_path)
    for step in ("synthesis", "layout"):
        if status.get(step) != "done":
            raise Missing(f"{status_path}: {step} {status.get(step, 'not run')}")
    if "equivalence" not in status:
        raise Missing(f"{status_path}: no equivalence line")

    reports = folder / "flow" / "reports" / "asap7" / unit / "base"
    signoff_path = reports / "signoff.txt"
    signoff = read_pairs(signoff_path)
    if signoff.get("unit") != unit:
        raise Missing(f"{signoff_path}: unit {signoff.get('unit', 'missing')}, expected {unit}")
    values = {key: number(signoff, key, signoff_path, float if key in REAL_FIELDS else int)
              for key in SIGNOFF_FIELDS}
    for key in ("cells", "signal_nets"):
        if values[key] <= 0:
            raise Missing(f"{signoff_path}: {key} {values[key]}, the layout holds no design")
    drc = drc_count(reports / "5_route_drc.rpt")

    proved = status["equivalence"].startswith("proved")
    test = status.get("netlist_test")
    if netlist_test is not None and test is None:
        raise Missing(f"{status_path}: no netlist_test line for {netlist_test}")
    routed = values["unrouted_nets"] == 0
    timed = all(values[f"{check}_slack_{corner}"] >= 0
                and values[f"{check}_violations_{corner}"] == 0
                for check, corner in zip(CHECKS, ("WC", "BC", "WC", "BC")))
    passed = (stale is None and routed and drc == 0 and proved and timed
              and (test is None or test.endswith("passed")))
    equivalence = "proved" if proved else short_verdict(status["equivalence"])
    if test is not None:
        equivalence += f"; {test}"
    verdict = "pass" if passed else "FAIL"
    if stale is not None:
        verdict = "STALE"
    row = (unit, build_name(params), f"{synth_cells(folder / 'synth' / 'cells.rpt'):,}",
           f"{values['cells']:,}", f"{values['area']:,.0f}", str(values["macros"]),
           f"{values['setup_slack_WC']:.0f}", f"{values['hold_slack_BC']:.0f}",
           f"{values['recovery_slack_WC']:.0f}", f"{values['removal_slack_BC']:.0f}",
           str(drc), "yes" if routed else f"no ({values['unrouted_nets']} nets)",
           equivalence, verdict)
    return row, passed, stale


def build_name(params):
    return " ".join(params) if params else "large"


def print_text(rows):
    widths = [max(len(row[i]) for row in rows) for i in range(len(COLUMNS))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def print_rst(rows):
    print(".. list-table:: Unit layouts\n   :header-rows: 1\n")
    for row in rows:
        print("   * - " + "\n     - ".join(row))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--units-file", required=True)
    parser.add_argument("--build", required=True, help="folder holding one folder per unit")
    parser.add_argument("--root", default=os.environ.get("HN_ROOT", Path(__file__).resolve().parents[1]),
                        help="tree whose sources the stamps are checked against")
    parser.add_argument("--rst", action="store_true", help="print a list-table")
    parser.add_argument("units", nargs="*", help="units to report (all of UNITS_FILE by default)")
    args = parser.parse_args()

    try:
        builds = read_units(args.units_file)
    except (Missing, OSError) as error:
        print(f"pnr report: {error}", file=sys.stderr)
        return 2
    units = args.units or list(builds)
    rows = [COLUMNS]
    missing = []
    failed = []
    stale = []
    for unit in units:
        if unit not in builds:
            missing.append(f"{unit} is not in {args.units_file}")
            continue
        try:
            row, passed, changes = unit_row(Path(args.build), Path(args.root), unit, *builds[unit])
        except Missing as error:
            missing.append(str(error))
            rows.append((unit, build_name(builds[unit][0])) + ("-",) * (len(COLUMNS) - 3) + ("MISSING",))
            continue
        rows.append(row)
        if changes is not None:
            stale.append(f"{unit} is stale against {args.root}: {changes}")
        if not passed:
            failed.append(unit)

    (print_rst if args.rst else print_text)(rows)
    for text in missing + stale:
        print(f"pnr report: {text}", file=sys.stderr)
    if failed:
        print(f"pnr report: sign-off missed by {' '.join(failed)}", file=sys.stderr)
    if missing:
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
