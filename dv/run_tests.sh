#!/usr/bin/env bash
# CI test list: unit tests, then the top-level runs, each at the size tb.mk gives it.
# A failing test that dv/known_issues.txt lists is reported but does not fail the run.
set -uo pipefail
build=${1:-build}
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p "$build/logs"

units="ffe tiadc mlse mlse_engine lvl pd lf seq out csr adapt adapt_engine mon"
top_full=$(make -s tb-tests-full)
top_reduced=$(make -s tb-tests-reduced)

known() {
  grep -q "^$1[[:space:]]" dv/known_issues.txt 2>/dev/null
}

# Top-level binaries build while the unit tests run
for size in full reduced; do
  make -s tb-build BUILD="$build" BUILD_SIZE="$size" TB_JOBS=2 >"$build/logs/tb_build_$size.log" 2>&1 &
done

printf '%s\n' $units | xargs -P "$jobs" -I{} sh -c \
  "JOBS=2 bash dv/run_unit.sh {} '$build' > '$build/logs/unit_{}.log' 2>&1; echo \$? > '$build/logs/unit_{}.rc'"
wait

passed=0
failed=0
unexpected=0
record() {
  local name=$1 rc=$2 detail=$3
  if [ "$rc" = 0 ]; then
    passed=$((passed + 1))
    echo "PASS  $name  $detail"
  else
    failed=$((failed + 1))
    if known "$name"; then
      echo "FAIL  $name  (known issue)  $detail"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL  $name  $detail"
    fi
  fi
}

for unit in $units; do
  rc=$(cat "$build/logs/unit_$unit.rc" 2>/dev/null || echo 1)
  record "unit_$unit" "$rc" "$(grep -E '^unit_' "$build/logs/unit_$unit.log" | tr '\n' ' ')"
done

run_top() {
  local size=$1
  local test=$2
  local bin=$build/tb_$size/Vhrx_tb
  local log=$build/logs/${test}_$size.log
  if [ -x "$bin" ]; then
    local start=$SECONDS
    "$bin" +verilator+rand+reset+2 +verilator+seed+1 +TEST="$test" >"$log" 2>&1
    echo $? >"$log.rc"
    echo $((SECONDS - start)) >"$log.seconds"
  else
    echo "testbench did not build" >"$log"
    echo 1 >"$log.rc"
  fi
}
export -f run_top
export build

{
  for test in $top_full; do echo "full $test"; done
  for test in $top_reduced; do echo "reduced $test"; done
} | xargs -P "$jobs" -L 1 bash -c 'run_top "$0" "$1"'

for size in full reduced; do
  [ -x "$build/tb_$size/Vhrx_tb" ] || tail -20 "$build/logs/tb_build_$size.log"
  list=$top_full
  [ "$size" = reduced ] && list=$top_reduced
  for test in $list; do
    log=$build/logs/${test}_$size.log
    rc=$(cat "$log.rc")
    result=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
    case "$result" in "0 passed"*) rc=1 ;; *" 0 failed") ;; *) rc=1 ;; esac
    seconds=$(cat "$log.seconds" 2>/dev/null || echo -)
    record "${test}_$size" "$rc" "$(grep -E '^RESULT' "$log" | tr '\n' ' ') ${result:-no result line} (${seconds} s)"
  done
done

echo "$passed passed, $failed failed"
[ "$unexpected" = 0 ]
