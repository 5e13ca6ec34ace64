#!/usr/bin/env python3
# ============================================================================
# source_stamp.py : hash of the sources of one laid out unit
# ============================================================================
"""Print the source stamp of UNIT built with PARAMS from the tree at ROOT.

The stamp is a SHA-256 over the design files that slang finds under UNIT in
rtl/hn.f (includes and packages too), the parameters, and every file of
syn/ but units.txt, whose row of the unit is covered by the parameters.
Paths are taken relative to ROOT, so trees in other folders agree.
"""

import argparse
import hashlib
import os
import subprocess
import sys
import tempfile
from pathlib import Path


class StampError(Exception):
    pass


def normal_params(params):
    values = []
    pending = False
    for param in params:
        if pending:
            values.append(param)
            pending = False
        elif param == "-G":
            pending = True
        elif param.startswith("-G"):
            values.append(param[2:])
        else:
            raise StampError(f"parameter '{param}' is not -GNAME=VALUE")
    if pending:
        raise StampError("-G without a value")
    return sorted(values)


def design_files(root, unit, params):
    lines = []
    for line in (root / "rtl" / "hn.f").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or "rtl/sim/" in line:
            continue
        lines.append(line.replace("${HN_ROOT}", str(root)))

    with tempfile.TemporaryDirectory() as folder:
        file_list = Path(folder) / "design.f"
        deps = Path(folder) / "deps.txt"
        file_list.write_text("\n".join(lines) + "\n")
        command = ["slang", "-q", "--ignore-unknown-modules", "--depfile-trim",
                   "--Mall", str(deps), "-f", str(file_list), "--top", unit]
        command += [f"-G{value}" for value in params]
        result = subprocess.run(command, cwd=root, capture_output=True, text=True)
        if result.returncode != 0 or not deps.is_file():
            message = (result.stderr or result.stdout).strip().splitlines()
            raise StampError(f"slang exit {result.returncode} on {unit}: "
                             f"{message[0] if message else 'no output'}")
        names = deps.read_text().split()

    files = set()
    for name in names:
        path = (root / name).resolve()
        try:
            files.add(path.relative_to(root.resolve()).as_posix())
        except ValueError:
            raise StampError(f"{name} is outside {root}") from None
    if not files:
        raise StampError(f"slang named no file of {unit}")
    return files


def file_digests(root, unit, params):
    files = design_files(root, unit, params)
    files |= {path.relative_to(root).as_posix()
              for path in (root / "syn").iterdir()
              if path.is_file() and path.name != "units.txt"}
    return {name: hashlib.sha256((root / name).read_bytes()).hexdigest()
            for name in sorted(files)}


def stamp(root, unit, params):
    """Return the stamp and the digest of each file that went into it."""
    root = Path(root).resolve()
    values = normal_params(params)
    digests = file_digests(root, unit, values)
    whole = hashlib.sha256()
    whole.update(f"unit {unit}\n".encode())
    for value in values:
        whole.update(f"param {value}\n".encode())
    for name, digest in digests.items():
        whole.update(f"file {name} {digest}\n".encode())
    return whole.hexdigest(), digests


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=os.environ.get("HN_ROOT"), required="HN_ROOT" not in os.environ)
    parser.add_argument("--files", help="also write 'DIGEST  PATH' of each file here")
    parser.add_argument("unit")
    parser.add_argument("params", nargs=argparse.REMAINDER, help="-GNAME=VALUE ...")
    args = parser.parse_args()
    try:
        digest, digests = stamp(args.root, args.unit, args.params)
    except (StampError, OSError) as error:
        print(f"source stamp: {error}", file=sys.stderr)
        return 2
    if args.files:
        Path(args.files).write_text("".join(f"{value}  {name}\n" for name, value in digests.items()))
    print(digest)
    return 0


if __name__ == "__main__":
    sys.exit(main())
