#!/usr/bin/env bash
# Closed-loop runs on a netlist binary and an RTL binary, with their result lines compared.
# Usage: dv/gate/compare.sh <netlist binary> <RTL binary> <out dir> <word>...
# A word is a GATE_TESTS word (test+KNOB=value...). Run it from the repository
# root, because some tests read their tables from dv/tests.
set -uo pipefail

netlist=${1:?netlist binary}
rtl=${2:?RTL binary}
out=${3:?output folder}
shift 3
jobs=${COMPARE_JOBS:-2}
[[ $# -gt 0 ]] || { echo "compare: no test given" >&2; exit 1; }
for binary in "$netlist" "$rtl"; do
  [[ -x $binary ]] || { echo "compare: no binary $binary" >&2; exit 1; }
done
mkdir -p "$out"

label() {
  local name=${1//[+=]/_}
  echo "${name,,}"
}

# One run as syn/gate.sh starts it, SEED seeding Verilator too
run_one() {
  local side=$1 binary=$2 word=$3
  local fields seed=1 plusargs knob log
  IFS=+ read -r -a fields <<< "$word"
  plusargs=(+TEST="${fields[0]}")
  for knob in "${fields[@]:1}"; do
    [[ $knob = SEED=* ]] && seed=${knob#SEED=}
    plusargs+=("+$knob")
  done
  log=$out/$(label "$word").$side
  /usr/bin/time -v -o "$log.time" \
    "$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" "${plusargs[@]}" > "$log.log" 2>&1
  echo $? > "$log.rc"
}
export -f run_one label
export out

# Netlist runs first, because they are the slower ones
for word in "$@"; do
  echo "netlist $netlist $word"
done > "$out/queue"
for word in "$@"; do
  echo "rtl $rtl $word"
done >> "$out/queue"
xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2"' < "$out/queue"

outcome() {
  local log=$1 result
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log.log" | tail -1)
  if [[ $(cat "$log.rc") = 0 && $result =~ ^[1-9][0-9]*\ passed,\ 0\ failed$ ]]; then
    echo "pass, $result"
  else
    echo "fail, ${result:-no result line}, exit $(cat "$log.rc")"
  fi
}
wall() {
  sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$1.time"
}

# Result lines side by side, and the first line that differs
status=0
printf '%s\t%s\t%s\t%s\t%s\t%s\n' word netlist rtl lines netlist_wall rtl_wall > "$out/summary.tsv"
for word in "$@"; do
  base=$out/$(label "$word")
  grep -E '^(PASS|FAIL|RESULT)' "$base.netlist.log" > "$base.netlist.lines"
  grep -E '^(PASS|FAIL|RESULT)' "$base.rtl.log" > "$base.rtl.lines"
  if cmp -s "$base.netlist.lines" "$base.rtl.lines"; then
    lines="equal ($(wc -l < "$base.rtl.lines") lines)"
  else
    status=1
    lines=$(paste -d '\n' "$base.netlist.lines" "$base.rtl.lines" /dev/null | awk '
      NR % 3 == 1 { netlist = $0 } NR % 3 == 2 { rtl = $0 }
      NR % 3 == 0 && netlist != rtl { line = (NR / 3)
        printf "line %d differs: netlist \"%s\", RTL \"%s\"", line, netlist, rtl; exit }')
    [[ -n $lines ]] || lines="one log has more lines"
  fi
  netlist_result=$(outcome "$base.netlist")
  rtl_result=$(outcome "$base.rtl")
  [[ $netlist_result = pass,* && $rtl_result = pass,* ]] || status=1
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$word" "$netlist_result" "$rtl_result" "$lines" \
    "$(wall "$base.netlist")" "$(wall "$base.rtl")" >> "$out/summary.tsv"
done
column -t -s $'\t' "$out/summary.tsv"
exit $status
