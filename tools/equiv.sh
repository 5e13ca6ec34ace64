#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck of a unit against another revision
# ============================================================================
# Usage: equiv.sh OUT_DIR UNIT REVISION [-G NAME=VALUE ...]
# The netlist of UNIT comes from the working tree through synth.sh; the
# reference is UNIT as written at the git REVISION, read by gatesyn ref.

set -euo pipefail

out=$1
unit=$2
revision=$3
shift 3
: "${HN_ROOT:?HN_ROOT must point to the repository}"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

here=$(cd "$(dirname "$0")" && pwd -P)
mkdir -p "$out"
out=$(cd "$out" && pwd -P)

# Parameters in both forms that synth.sh takes, one -GNAME=VALUE each
params=()
while [ $# -gt 0 ]; do
  case $1 in
    -G) params+=("-G$2"); shift 2 ;;
    -G*) params+=("$1"); shift ;;
    *) echo "equiv.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

# Sources of the reference revision
golden=$out/golden_src
rm -rf "$golden"
mkdir -p "$golden"
git -C "$HN_ROOT" archive "$revision" rtl | tar -x -C "$golden"
echo "equiv: reference $unit at $(git -C "$HN_ROOT" rev-parse --short "$revision")"

# Netlist of the working tree
bash "$here/synth.sh" "$unit" "$out/synth" "${params[@]}" > "$out/synth.log" 2>&1 \
  || { tail -n 20 "$out/synth.log"; echo "equiv: synthesis failed"; exit 1; }

# eqcheck wants its inputs one folder below the folder it runs in
eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"
cp "$out/synth/$unit.v" "$eq/in/net.v"
mapfile -t libs < <(sed -n 's/^--lib \(.*\)$/\1/p' "$out/synth/libs.txt")
grep -v 'rtl/sim/macros.f' "$golden/rtl/hn.f" | sed "s|\${HN_ROOT}|$golden|g" > "$eq/golden.f"
gatesyn ref --top "$unit" $(printf -- '--lib %s ' "${libs[@]}") "${params[@]}" \
  -f "$eq/golden.f" -o "$eq/in/ref.v" --findings "$eq/findings.txt" > "$eq/ref.log" 2>&1 \
  || { tail -n 20 "$eq/ref.log"; echo "equiv: no reference written"; exit 1; }

# Findings other than the names in use, which the check should know of
grep -vE '^(wire|memory|module|file|box) ' "$eq/findings.txt" | sed 's/^/equiv: reference finding: /' || true

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['$out/synth/stages']"
  echo "budget_wall_s: 1200"
  echo "threads: ${HN_EQUIV_THREADS:-2}"
} > "$eq/job.yaml"

status=0
(cd "$eq" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
grep -m 1 "Verdict" "$eq/eqcheck.log" || tail -n 5 "$eq/eqcheck.log"
if [[ $status -ne 0 ]]; then
  echo "equiv: $unit is not proved equal to its reference (exit $status)"
  exit 1
fi
echo "equiv: $unit proved equal to its reference"
