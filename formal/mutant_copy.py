#!/usr/bin/env python3
# ============================================================================
# mutant_copy.py : one mutant row applied to a renamed module copy
# ============================================================================
"""Empties OUT and writes OUT/<id>/<file name> for each row id: the row's RTL
file with the row applied exactly as the mutant runs apply it, and its
module renamed to <module>_mutant, so that the design and the copy can sit
in one proof.

    python3 formal/mutant_copy.py build/formal/mutants M055 M056
"""

import argparse
import re
import shutil
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(root / "dv" / "mutants"))
import run as mutants  # noqa: E402  (table reader and row apply)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("out")
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", default=str(root / "dv" / "mutants" / "mutants.tsv"))
    args = parser.parse_args()

    _, rows = mutants.read_table(Path(args.table))
    rows = {row["id"]: row for row in rows}
    failed = 0

    # No copy of an earlier run is left for a row that is not written now
    out = Path(args.out)
    if out.exists():
        shutil.rmtree(out)

    for ident in args.ids:
        row = rows.get(ident)
        if row is None:
            print(f"mutant_copy: {ident} is not in the table")
            failed += 1
            continue

        # Same layout as a mutant run's tree, so the row applies as it does there
        folder = out / ident
        tree = folder / "tree"
        (tree / row["file"]).parent.mkdir(parents=True)
        shutil.copy(root / row["file"], tree / row["file"])
        if not mutants.apply(row, tree):
            print(f"mutant_copy: {ident} does not apply, its line is gone from {row['file']}")
            shutil.rmtree(folder)
            failed += 1
            continue

        text = (tree / row["file"]).read_text()
        text, renamed = re.subn(r"^(\s*module\s+)(\w+)", r"\1\2_mutant", text, count=1,
                                flags=re.MULTILINE)
        if not renamed:
            print(f"mutant_copy: {ident} has no module header in {row['file']}")
            shutil.rmtree(folder)
            failed += 1
            continue
        target = folder / Path(row["file"]).name
        target.write_text(text)
        shutil.rmtree(tree)
        print(f"mutant_copy: {ident} {row['file']}:{row['line']} written to {target}")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
