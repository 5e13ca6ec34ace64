#!/usr/bin/env bash
# ============================================================================
# elab.sh : whole-design structural check in gatesyn
# ============================================================================
# Usage: elab.sh TOP OUT_DIR [-G NAME=VALUE ...]
# Refuses latches, combinational loops, undriven and multiply driven nets.
# The clock gate is a black box and the macro models are trusted sources.

set -euo pipefail

top=$1
out=$2
shift 2
: "${HN_ROOT:?HN_ROOT must point to the repository}"

mkdir -p "$out"
grep -v 'rtl/sim/macros.f' "$HN_ROOT/rtl/hn.f" > "$out/design.f"

trusted=()
while read -r file; do
  [[ -z $file || $file == \#* ]] && continue
  trusted+=(--ours "${file//\$\{HN_ROOT\}/$HN_ROOT}")
done < "$HN_ROOT/rtl/sim/macros.f"

gatesyn lint --top "$top" --rules chip --no-latches --blackbox hn_clock_gate \
  "${trusted[@]}" "$@" -f "$out/design.f" 2>&1 | tee "$out/elab.log"
