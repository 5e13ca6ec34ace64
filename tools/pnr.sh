#!/usr/bin/env bash
# ============================================================================
# pnr.sh : gatesyn then laypnr under OpenROAD-flow-scripts
# ============================================================================
# Usage: pnr.sh OUT_DIR UNIT [-G NAME=VALUE ...]
# Synthesizes one block with synth.sh, takes the netlist through the stock
# flow with laypnr, checks routing DRC and slack at both corners, proves the
# routed netlist equal to the RTL with eqcheck, and runs the unit test named
# by HN_NETLIST_TEST (a file list and top, as in dv/tests.txt) on the routed
# netlist in Poppy from unknown register values.

set -euo pipefail

out=$1
unit=$2
shift 2
params=("$@")
: "${HN_ROOT:?HN_ROOT must point to the repository}"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

mkdir -p "$out"
out=$(cd "$out" && pwd)
here=$(cd "$(dirname "$0")" && pwd)

bash "$here/synth.sh" "$unit" "$out/synth" "${params[@]}"

# The netlist holds one module per kept level; the flow reads it as given.
cd "$out"
status=0
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$HN_ROOT/syn/config.mk" \
  DESIGN_NAME="$unit" \
  OPENROAD_EXE="$(command -v laypnr)" \
  SYNTH_NETLIST_FILES="$out/synth/$unit.v" \
  WORK_HOME="$out/flow" \
  > "$out/flow.log" 2>&1 || status=$?
if [[ $status -ne 0 ]]; then
  tail -n 30 "$out/flow.log"
  echo "pnr: flow failed, see $out/flow.log"
  exit 1
fi

# Sign-off figures from the final reports
base=$out/flow/reports/asap7/$unit/base
[[ -f $base/6_finish.rpt ]] || { echo "pnr: no final report"; exit 1; }
grep -E "^(tns max|wns max|worst slack max|setup violation count|hold violation count)" \
  "$base/6_finish.rpt"
hold_slack=$(awk '/report_checks -path_delay min$/ {on = 1} on && /slack/ {print $1; exit}' \
  "$base/6_finish.rpt")
echo "worst hold slack $hold_slack"

failed=0
if [[ -s $base/5_route_drc.rpt ]]; then
  echo "pnr: router DRC violations in $base/5_route_drc.rpt"
  failed=1
fi
if ! grep -qE "^setup violation count 0$" "$base/6_finish.rpt" \
   || ! grep -qE "^hold violation count 0$" "$base/6_finish.rpt"; then
  echo "pnr: timing violations"
  failed=1
fi

# Routed netlist against the RTL; eqcheck wants its inputs one folder below
eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"
cp "$out/flow/results/asap7/$unit/base/6_final.v" "$eq/in/routed.v"
mapfile -t libs < <(sed -n 's/^--lib \(.*\)$/\1/p' "$out/synth/libs.txt")
gatesyn ref --top "$unit" $(printf -- '--lib %s ' "${libs[@]}") "${params[@]}" \
  -f "$out/synth/design.f" -o "$eq/in/ref.v" --findings "$eq/in/findings.txt" > "$eq/ref.log" 2>&1
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['$out/synth/stages']"
  echo "budget_wall_s: 1200"
} > "$eq/job.yaml"
if (cd "$eq" && eqcheck --config job.yaml > eqcheck.log 2>&1); then
  grep -m 1 "Verdict" "$eq/eqcheck.log"
else
  tail -n 5 "$eq/eqcheck.log"
  echo "pnr: the routed netlist is not proved equal to the RTL"
  failed=1
fi

# Unit test on the routed netlist, with the ASAP7 cell models
if [[ -n ${HN_NETLIST_TEST:-} ]]; then
  read -r test_list test_top test_seed <<< "$HN_NETLIST_TEST"
  gl=$out/netlist_test
  mkdir -p "$gl"
  cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
  {
    echo "+define+HN_NETLIST"
    ls "$cells"/*RVT*.v
    echo "$cells/empty.v"
    echo "$out/flow/results/asap7/$unit/base/6_final.v"
    grep -vE "rtl/${unit}(_[a-z_]+)?\.sv" "$HN_ROOT/$test_list"
  } > "$gl/netlist.f"
  if (cd "$gl" && poppy sim -f netlist.f --top "$test_top" --seed "${test_seed:-1}" \
        --timescale 1ns/1ps -nospecify > sim.log 2>&1); then
    echo "pnr: $test_top passes on the routed netlist"
  else
    tail -n 5 "$gl/sim.log"
    echo "pnr: $test_top FAILED on the routed netlist"
    failed=1
  fi
fi

[[ $failed -eq 0 ]] || exit 1
echo "pnr: $unit routed with no router DRC violation and no setup or hold violation,"
echo "pnr: and proved equal to its RTL"
