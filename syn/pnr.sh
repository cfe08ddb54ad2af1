#!/usr/bin/env bash
# Place and route one unit with the OpenROAD flow and check the result.
# Usage: syn/pnr.sh <build-dir> <unit>
set -euo pipefail

build=$(realpath -m "$1")
unit=$2
work=$build/pnr/$unit
root=$(pwd)
mkdir -p "$work"
export TMPDIR=/tmp

make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
  HRX_UNIT="$unit" HRX_ROOT="$root" WORK_HOME="$work" NUM_CORES="$(nproc)" \
  > "$work/flow.log" 2>&1 || { tail -30 "$work/flow.log"; exit 1; }

reports=$work/reports/asap7/hrx_$unit/base
finish=$reports/6_finish.rpt
drc=$reports/5_route_drc.rpt
[[ -f $finish ]] || { echo "pnr: no $finish"; exit 1; }
[[ -f $drc ]] || { echo "pnr: no $drc"; exit 1; }

# Setup from the slow corner's worst path, hold from the minimum-delay paths
setup=$(sed -n 's/^worst slack max \([-0-9.]*\).*/\1/p' "$finish" | head -1)
hold=$(awk '/^finish /{section = $0} section ~ /path_delay min/ && / slack \(/{
  if (best == "" || $1 < best) best = $1} END {print best}' "$finish")
fmax=$(sed -n 's/.*fmax = \([0-9.]*\).*/\1/p' "$finish" | head -1)
violations=$(grep -c "violation" "$drc" || true)
[[ -n $setup && -n $hold && -n $fmax ]] || { echo "pnr: unparsed report $finish"; exit 1; }

echo "pnr $unit: worst setup slack $setup ps, worst hold slack $hold ps, fmax $fmax MHz, router DRC $violations"
awk -v s="$setup" -v h="$hold" -v d="$violations" 'BEGIN { exit !(s >= 0 && h >= 0 && d == 0) }'
