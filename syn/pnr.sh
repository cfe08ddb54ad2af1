#!/usr/bin/env bash
# Place and route one unit with the OpenROAD flow and check the result.
# Usage: syn/pnr.sh <build-dir> <unit>   (NUM_CORES cores, 4 unless set)
# The abstract of every unit is written too, for the units that use it as a macro.
set -euo pipefail

build=$(realpath -m "$1")
unit=$2
work=$build/pnr/$unit
root=$(pwd)
mkdir -p "$work"
export TMPDIR=/tmp

# Wall time and the peak memory of the largest step go to time.txt
/usr/bin/time -f '%e %M' -o "$work/time.txt" \
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
  HRX_UNIT="$unit" HRX_ROOT="$root" HRX_BUILD="$build" WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-4}" finish generate_abstract > "$work/flow.log" 2>&1 ||
  { tail -30 "$work/flow.log"; exit 1; }

reports=$work/reports/asap7/hrx_$unit/base
summary=$reports/6_hrx_summary.rpt
drc=$reports/5_route_drc.rpt
abstract=$work/results/asap7/hrx_$unit/base/hrx_$unit
for file in "$summary" "$drc" "$reports/6_finish.rpt" "$abstract.lef" \
  "${abstract}_WC.lib" "${abstract}_BC.lib"; do
  [[ -f $file ]] || { echo "pnr: no $file"; exit 1; }
done
read -r seconds kilobytes < "$work/time.txt"
[[ $seconds =~ ^[0-9.]+$ && $kilobytes =~ ^[0-9]+$ ]] ||
  { echo "pnr: unparsed $work/time.txt"; exit 1; }

# One line per corner, then cells and unrouted nets, as summary.tcl writes them
number='-?[0-9]+\.[0-9]'
for corner in WC BC; do
  grep -Eq "^corner $corner setup $number hold $number\$" "$summary" ||
    { echo "pnr: no $corner slack in $summary"; exit 1; }
done
grep -Eq "^cells [0-9]+ macros [0-9]+ area $number\$" "$summary" &&
  grep -Eq '^unrouted [0-9]+$' "$summary" || { echo "pnr: unparsed $summary"; exit 1; }
[[ $(wc -l < "$summary") -eq 4 ]] || { echo "pnr: unparsed $summary"; exit 1; }
fmax=$(sed -n 's/.*fmax = \([0-9.]*\).*/\1/p' "$reports/6_finish.rpt" | head -1)
[[ -n $fmax ]] || { echo "pnr: no fmax in $reports/6_finish.rpt"; exit 1; }
violations=$(grep -c "violation" "$drc" || true)
routed=$(sed -n 's/.*DRT-0199\] *Number of violations = \([0-9]*\).*/\1/p' \
  "$work/logs/asap7/hrx_$unit/base/5_2_route.log" | tail -1)
[[ -n $routed ]] || { echo "pnr: no final violation count in 5_2_route.log"; exit 1; }

echo "pnr $unit:"
sed 's/^/  /' "$summary"
echo "  router DRC violations $violations (last pass $routed), fmax $fmax MHz"
awk -v s="$seconds" -v k="$kilobytes" 'BEGIN {
  printf "  wall %d:%02d, peak memory %.1f GB\n", s / 3600, s % 3600 / 60, k / 1048576 }'
awk -v d="$((violations + routed))" '
  /^corner/ && ($4 < 0 || $6 < 0) { bad = 1 }
  /^unrouted/ && $2 != 0 { bad = 1 }
  END { exit bad || d != 0 }' "$summary" || { echo "pnr $unit: FAILED"; exit 1; }
echo "pnr $unit: passed"
