#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck of one unit against an earlier revision
# ============================================================================
# Usage: equiv.sh TOP OUT_DIR GOLDEN_REV [-G NAME=VALUE ...] [-s INSTANCE ...]
# The working tree's TOP is synthesized by gatesyn and proved by eqcheck equal
# to TOP as written at GOLDEN_REV. The clock gate is a black box on both sides
# and the macros are compared at their pins, from the reset rst_ni = 0 on.
# Only exit 0 is a pass.
#
# -s names the instance of a part that was split out of TOP since GOLDEN_REV.
# Its prefix is taken off the instance names of the netlist, so that registers
# and macros pair by name with the golden; the synthesis hints then no longer
# fit and are left out. A name that would then appear twice stops the run.

set -euo pipefail

top=$1
out=$2
rev=$3
shift 3
: "${HN_ROOT:?HN_ROOT must point to the repository}"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

platform=$FLOW_HOME/platforms/asap7
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/golden_src" "$out/run"
mkdir -p "$out/golden_src" "$out/run/in"

params=()
strip=()
while [ $# -gt 0 ]; do
  case $1 in
    -G) params+=(-G "$2"); shift 2 ;;
    -G*) params+=(-G "${1#-G}"); shift ;;
    -s) strip+=("$2"); shift 2 ;;
    *) echo "equiv.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

# Slow corner cells, then the macros, as in synth.sh
libs=()
for group in AO INVBUF OA SIMPLE; do
  libs+=(--lib "$(ls "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib* | head -n 1)")
done
libs+=(--lib "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
for macro in $(sed -n 's|.*rtl/sim/\(fake[a-z0-9_]*\)\.sv|\1|p' "$HN_ROOT/rtl/sim/macros.f"); do
  libs+=(--lib "$platform/lib/NLDM/$macro.lib")
done

# Golden sources from the revision, candidate sources from the working tree
git -C "$HN_ROOT" archive "$rev" rtl | tar -x -C "$out/golden_src"
grep -v 'rtl/sim/macros.f' "$out/golden_src/rtl/hn.f" \
  | sed "s|\${HN_ROOT}|$out/golden_src|" > "$out/golden.f"
grep -v 'rtl/sim/macros.f' "$HN_ROOT/rtl/hn.f" \
  | sed "s|\${HN_ROOT}|$HN_ROOT|" > "$out/candidate.f"

gatesyn ref --top "$top" "${libs[@]}" --blackbox hn_clock_gate "${params[@]}" \
  --findings "$out/golden.findings" -o "$out/run/in/golden.v" -f "$out/golden.f" \
  2>&1 | tee "$out/equiv.log"

gatesyn --top "$top" "${libs[@]}" --blackbox hn_clock_gate "${params[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$HN_ROOT/syn/constraints.sdc" --same-polarity --threads 2 \
  --stages "$out/run/in/stages" -o "$out/synth.v" -f "$out/candidate.f" \
  2>&1 | tee -a "$out/equiv.log"

# Instance names lose the prefix of each part named by -s
hints="hints: ['in/stages']"
cp "$out/synth.v" "$out/run/in/candidate.v"
for inst in "${strip[@]}"; do
  sed -E -i "s/^(\s+[A-Za-z0-9_]+ )\\\\$inst\\./\\1\\\\/" "$out/run/in/candidate.v"
  hints=""
done
dups=$(sed -nE 's/^\s+[A-Za-z0-9_]+ (\\?[^ (]+) +\(.*/\1/p' "$out/run/in/candidate.v" | sort | uniq -d | head -n 5)
if [ -n "$dups" ]; then
  echo "equiv.sh: instance names appear twice after -s: $dups" >&2
  exit 5
fi

# An x of the golden, such as a read past the end of an array, may take any
# value in the netlist, as the checker's notes for ref findings ask
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/golden.findings"; then
  golden_x=dont_care
fi

liberty=""
for ((i = 1; i < ${#libs[@]}; i += 2)); do
  liberty+="'${libs[i]}', "
done
liberty=${liberty%, }
cat > "$out/run/job.yaml" <<JOB
input_paths:
  - ['in/golden.v', 'in/golden.v.boxes']
  - ['in/candidate.v', 'in/golden.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$liberty]
mode: replace
golden_x: $golden_x
reset: {rst_ni: 0}
reset_cycles: 1
coarse_cells: true
clock: ['clk_i']
$hints
budget_wall_s: 1800
report_json: 'report.json'
JOB

# The checker refuses inputs in its working folder, so they lie one below it
cd "$out/run"
set +e
eqcheck --config job.yaml 2>&1 | tee -a "$out/equiv.log"
status=${PIPESTATUS[0]}
set -e
echo "equiv.sh: $top against $rev, eqcheck exit $status"
exit "$status"
