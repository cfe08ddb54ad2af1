#!/usr/bin/env bash
# Build and run one unit test at both block sizes; the last line must report no failure.
set -euo pipefail
unit=$1
build=${2:-build}
jobs=${JOBS:-4}
root=$(pwd)
rtl_root=${RTL_ROOT:-$root}
tb=dv/unit/$unit/hrx_${unit}_tb.sv
[ -f "$tb" ] || { echo "missing $tb"; exit 1; }
command -v /usr/bin/time >/dev/null || { echo "missing /usr/bin/time"; exit 1; }

# The 16-symbol build compiles in about half the time, so a failing test
# (a mutant, say) usually stops before the 144-symbol build
sizes="16 144"
grep -q "parameter int SYMBOLS" "$tb" || sizes="0"

# Wall, user and system seconds of each build and run
timed() {
  local record=$1
  shift
  /usr/bin/time -f '%e %U %S' -o "$record" "$@"
}

# Verilator runs from the RTL root with relative paths and one object per
# generated file, so the mutants of a unit generate the same C++ outside the
# mutated module and share those objects through the compiler cache.
# A mutant root links dv to ours. We compile at -O0, which halves the build
# of the large units (mlse, mlse_engine, csr), and every run stays under a
# minute of CPU time.
[ -d "$rtl_root/dv/unit/$unit" ] || { echo "missing $rtl_root/dv/unit/$unit"; exit 1; }
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Coverage build (COVERAGE=1): each run writes its data to dat/unit_<unit>_s<size>.dat
coverage=()
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage=(--coverage-line --coverage-user dv/coverage/hrx_coverage.vlt)
  mkdir -p "$build/dat"
fi

for size in $sizes; do
  dir=$build/unit_${unit}_s$size
  mkdir -p "$dir"
  params=()
  [ "$size" = 0 ] || params=(-GSYMBOLS="$size")
  if ! (cd "$rtl_root" && timed "$dir/build.time" verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Irtl/common \
      --x-assign unique --x-initial unique -CFLAGS -O0 --output-groups 0 "${coverage[@]}" \
      --top-module "hrx_${unit}_tb" "${params[@]}" -Mdir "$dir" -o Vunit \
      $(cat rtl/hrx_files.f) $(ls rtl/*/hrx_*_checker.sv 2>/dev/null) dv/unit/common/*.sv dv/unit/$unit/*.sv \
      >"$dir/build.log" 2>&1); then
    tail -40 "$dir/build.log"
    echo "unit_$unit s$size: build failed"
    exit 1
  fi
  output=()
  if [ "${#coverage[@]}" != 0 ]; then
    dat=$build/dat/unit_${unit}_s$size.dat
    rm -f "$dat"
    output=(+verilator+coverage+file+"$dat")
  fi
  (cd "$dir" && timed run.time ./Vunit +verilator+rand+reset+2 +verilator+seed+1 "${output[@]}" \
      +cases="$root/dv/tests/cases/$unit" +symbols="$size") >"$dir/run.log" 2>&1 && rc=0 || rc=$?
  last=$(grep -E '^[A-Za-z]*:? ?[0-9]+ passed, [0-9]+ failed' "$dir/run.log" | tail -1 || true)
  echo "unit_$unit s$size: ${last:-no result line}"
  case "$last" in
    "0 passed"*|*" 0 passed"*) echo "no check ran"; exit 1 ;;
    *" 0 failed"*) [ "$rc" = 0 ] || { echo "exit code $rc"; exit 1; } ;;
    *) tail -20 "$dir/run.log"; exit 1 ;;
  esac
done
