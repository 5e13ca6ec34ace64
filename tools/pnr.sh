#!/usr/bin/env bash
# ============================================================================
# pnr.sh : gatesyn, laypnr and eqcheck on one unit
# ============================================================================
# Usage: pnr.sh OUT_DIR UNIT [-G NAME=VALUE ...]
# Synthesizes one unit with synth.sh, takes the netlist through the stock
# flow with laypnr (settings and the sign-off hook in syn/), proves the routed
# netlist equal to the RTL with eqcheck, and runs the unit test named by
# HN_NETLIST_TEST ("FILE_LIST TOP SEED", as in dv/tests.txt) on the routed
# netlist in Poppy from unknown register values. Each step writes its result
# to OUT_DIR/status.txt, which pnr_report.py reads with the flow's reports.
# The first is the source stamp of source_stamp.py, with the digest of each
# file in OUT_DIR/sources.txt.
# NUM_CORES, when set, is the thread count of each layout step.
# HN_PNR_RESUME=1 keeps the synthesis and the finished layout steps of an
# earlier run whose source stamp equals the current one, lets the flow go on
# from its last finished step, and runs the proof and netlist test again (for
# a run stopped part way, or a proof that ran out of its budget on a busy
# machine).
# HN_EQ_BUDGET_S is the wall budget of the proof in seconds.

set -uo pipefail

out=$1
unit=$2
shift 2
params=("$@")
: "${HN_ROOT:?HN_ROOT must point to the repository}"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

here=$(cd "$(dirname "$0")" && pwd)
resume=${HN_PNR_RESUME:-0}
if [[ $resume == 1 ]]; then
  if ! grep -qx "synthesis done" "$out/status.txt" 2>/dev/null; then
    echo "pnr: $unit has no finished synthesis in $out to resume from"
    exit 1
  fi
  old_sources=$(sed -n 's/^sources //p' "$out/status.txt")
else
  rm -rf "$out"
fi
mkdir -p "$out"
out=$(cd "$out" && pwd)
status_file=$out/status.txt
started=$(date +%s)

note() {
  echo "$1 $2" >> "$status_file"
}

finish() {
  note wall_s $(($(date +%s) - started))
  exit "$1"
}

{
  echo "unit $unit"
  echo "params ${params[*]:-default}"
} > "$status_file"

# ----------------------------------------------------------------------------
# Source stamp
# ----------------------------------------------------------------------------

if ! sources=$(python3 "$here/source_stamp.py" --root "$HN_ROOT" --files "$out/sources.txt" \
                 "$unit" "${params[@]}" 2> "$out/stamp.log"); then
  note sources failed
  cat "$out/stamp.log"
  echo "pnr: $unit source stamp failed"
  finish 1
fi
note sources "$sources"

if [[ $resume == 1 && $sources != "$old_sources" ]]; then
  note synthesis "stale (sources changed since it was made)"
  echo "pnr: $unit sources changed since its synthesis, lay it out again"
  finish 1
fi

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

if [[ $resume == 1 ]]; then
  :
elif ! bash "$here/synth.sh" "$unit" "$out/synth" "${params[@]}" > "$out/synth.log" 2>&1; then
  note synthesis failed
  echo "pnr: $unit synthesis failed, see $out/synth.log"
  finish 1
fi
note synthesis done

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

flow_args=(
  -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$HN_ROOT/syn/config.mk"
  DESIGN_NAME="$unit"
  OPENROAD_EXE="$(command -v laypnr)"
  SYNTH_NETLIST_FILES="$out/synth/$unit.v"
  WORK_HOME="$out/flow"
)
[[ -n ${NUM_CORES:-} ]] && flow_args+=(NUM_CORES="$NUM_CORES")

# The flow runs its steps in order, so the options of a calling make, such
# as -j and -k, are kept from it.
# On a resume the flow's synthesis results are marked old, so that the flow
# goes on from its last finished step instead of starting again.
if [[ $resume == 1 ]]; then
  flow_args+=(-o "$out/flow/results/asap7/$unit/base/1_2_yosys.v"
              -o "$out/flow/results/asap7/$unit/base/1_2_yosys.sdc")
fi
if ! (cd "$out" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make "${flow_args[@]}" \
        > "$out/flow.log" 2>&1); then
  note layout failed
  tail -n 20 "$out/flow.log"
  echo "pnr: $unit layout flow failed, see $out/flow.log"
  finish 1
fi
note layout done

base=$out/flow/reports/asap7/$unit/base
routed=$out/flow/results/asap7/$unit/base/6_final.v
failed=0

# ----------------------------------------------------------------------------
# Routed netlist against the RTL
# ----------------------------------------------------------------------------
# eqcheck takes its inputs one folder below its working folder.

eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"
cp "$routed" "$eq/in/routed.v"
mapfile -t libs < <(sed -n 's/^--lib \(.*\)$/\1/p' "$out/synth/libs.txt")
if ! gatesyn ref --top "$unit" $(printf -- '--lib %s ' "${libs[@]}") "${params[@]}" \
     -f "$out/synth/design.f" -o "$eq/in/ref.v" --findings "$eq/in/findings.txt" \
     > "$eq/ref.log" 2>&1; then
  note equivalence "no reference (gatesyn ref failed)"
  failed=1
else
  golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$eq/in/findings.txt"; then
    golden_x=dont_care
  fi
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: ['clk_i']"
    echo "hints: ['$out/synth/stages']"
    echo "budget_wall_s: ${HN_EQ_BUDGET_S:-3600}"
  } > "$eq/job.yaml"
  (cd "$eq" && eqcheck --config job.yaml > eqcheck.log 2>&1)
  eq_exit=$?
  verdict=$(grep -m 1 -i "verdict" "$eq/eqcheck.log" | tr -s ' ' | cut -c1-120)
  if [[ $eq_exit -eq 0 ]]; then
    note equivalence "proved ($verdict)"
  else
    note equivalence "failed (eqcheck exit $eq_exit: ${verdict:-no verdict})"
    failed=1
  fi
fi

# ----------------------------------------------------------------------------
# Unit test on the routed netlist
# ----------------------------------------------------------------------------

if [[ -n ${HN_NETLIST_TEST:-} ]]; then
  read -r test_list test_top test_seed <<< "$HN_NETLIST_TEST"
  gl=$out/netlist_test
  mkdir -p "$gl"
  cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
  {
    echo "+define+HN_NETLIST"
    ls "$cells"/*RVT*.v
    echo "$cells/empty.v"
    echo "$routed"
    grep -vE "rtl/${unit}(_[a-z_]+)?\.sv" "$HN_ROOT/$test_list"
  } > "$gl/netlist.f"
  if (cd "$gl" && poppy sim -f netlist.f --top "$test_top" --seed "${test_seed:-1}" \
        --timescale 1ns/1ps -nospecify > sim.log 2>&1); then
    note netlist_test "$test_top passed"
  else
    note netlist_test "$test_top failed"
    tail -n 5 "$gl/sim.log"
    failed=1
  fi
fi

finish "$failed"
