#!/usr/bin/env bash
# ============================================================================
# synth.sh : gatesyn synthesis to ASAP7 with timing report
# ============================================================================
# Usage: synth.sh TOP OUT_DIR [-G NAME=VALUE ...]
# Writes OUT_DIR/TOP.v, cells.rpt, estimate.rpt, timing.rpt and synth.log.

set -euo pipefail

top=$1
out=$2
shift 2
: "${HN_ROOT:?HN_ROOT must point to the repository}"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

platform=$FLOW_HOME/platforms/asap7
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Slow corner cells, then the macros, since the first library sets the units
libs=()
for group in AO INVBUF OA SIMPLE; do
  libs+=(--lib "$(ls "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib* | head -n 1)")
done
libs+=(--lib "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
for macro in $(sed -n 's|.*rtl/sim/\(fake[a-z0-9_]*\)\.sv|\1|p' "$HN_ROOT/rtl/sim/macros.f"); do
  libs+=(--lib "$platform/lib/NLDM/$macro.lib")
done

grep -v 'rtl/sim/macros.f' "$HN_ROOT/rtl/hn.f" > "$out/design.f"
printf '%s %s\n' "${libs[@]}" > "$out/libs.txt"

# Parameters given as -G NAME=VALUE or -GNAME=VALUE
params=()
while [ $# -gt 0 ]; do
  case $1 in
    -G) params+=("$2"); shift 2 ;;
    -G*) params+=("${1#-G}"); shift ;;
    *) echo "synth.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

# Fake macros keep no model in synthesis; their Liberty cells stand in. The
# script also writes estimate.rpt, the paths behind the layout estimate.
gatesyn --run-record "$out/run.json" "$HN_ROOT/tools/synth.tcl" "$top" "$out" \
  "$out/design.f" "$out/libs.txt" "$HN_ROOT/syn/constraints.sdc" "$(nproc)" "${params[@]}" \
  2>&1 | tee "$out/synth.log"

# Timing of the netlist at the slow corner
gatesyn -e "
  $(printf 'read_liberty %s; ' "${libs[@]/--lib/}")
  read_verilog $out/$top.v
  link_design -as_written $top
  read_sdc $HN_ROOT/syn/constraints.sdc
  report_checks -path_count 20 -format end > $out/timing.rpt
  report_checks -path_count 5 >> $out/timing.rpt
" 2>&1 | tee -a "$out/synth.log"

grep -E "FLOW-04[0-2]" "$out/synth.log" || true
echo "synthesis: netlist $out/$top.v, reports in $out"
