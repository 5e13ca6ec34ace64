#!/usr/bin/env bash
# ============================================================================
# netlist.sh : Poppy run of a testbench on the synthesized netlist
# ============================================================================
# Usage: netlist.sh NETLIST FILELIST TOP SEED [PLUSARGS...]
# Writes netlist.f in the current folder.

set -euo pipefail

netlist=$1
filelist=$2
top=$3
seed=$4
shift 4
: "${HN_ROOT:?HN_ROOT must point to the repository}"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
[[ -f $netlist ]] || { echo "netlist.sh: no netlist $netlist" >&2; exit 1; }
[[ -f $filelist ]] || { echo "netlist.sh: no file list $filelist" >&2; exit 1; }
compgen -G "$cells/*RVT*.v" > /dev/null || { echo "netlist.sh: no cell models in $cells" >&2; exit 1; }

# The file list's RTL is replaced by the netlist. Its include folders,
# packages and macro models stay, since the testbench and the netlist need them.
rtl_list=$HN_ROOT/rtl/hn.f
{
  echo "+define+HN_NETLIST"
  ls "$cells"/*RVT*.v
  echo "$cells/empty.v"
  while read -r line; do
    case $line in
      -f*rtl/hn.f)
        grep -E '^\+incdir\+|_pkg\.sv$|rtl/sim/macros\.f$' "$rtl_list" ;;
      *)
        echo "$line" ;;
    esac
  done < "$filelist"
  echo "$netlist"
} > netlist.f

if ! grep -q "rtl/sim/macros.f" netlist.f; then
  echo "netlist.sh: $filelist does not read rtl/hn.f, so the netlist would not replace it" >&2
  exit 1
fi

start=$(date +%s)
status=0
poppy sim -f netlist.f --top "$top" --seed "$seed" --timescale 1ns/1ps -nospecify "$@" || status=$?
echo "netlist.sh: $top on $(basename "$netlist") exit $status after $(( $(date +%s) - start )) s"
exit $status
