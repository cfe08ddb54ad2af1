#!/usr/bin/env bash
# Seed sweep of the top-level tests, run by make tb-sweep (dv/tb/tb.mk)
set -uo pipefail

if [ $# -lt 6 ]; then
  echo "usage: $0 <binary> <full|reduced> <first seed> <runs> <jobs> <build> [list]" >&2
  exit 2
fi
binary=$1
size=$2
first=$3
runs=$4
jobs=$5
build=$6
list_only=${7:-0}
run_limit=${SWEEP_TIMEOUT:-$([ "$size" = full ] && echo 14400 || echo 900)}
logs=$build/tb_$size/sweep_${first}_$runs

# The order is part of the seed's meaning: the test of seed s is entry s mod 21
tests=(top_acquire pi_wrap_ramp freq_step los_relock sigdet_flap reset_lane reset_apb
  commit_back2back commit_inflight commit_detect commit_precode commit_ffe_main mode_switch
  ui_pause detect_switch commit_tables mon_prbs_los long_bringup soak relock_reload
  eye_long_dwell)
modes=(pam4_53g pam4_26g nrz_26g)
channels=(short mid long)
detects=(slicer dfe1 mlse)

case "$size" in full | reduced) ;; *)
  echo "BUILD_SIZE must be full or reduced, not $size" >&2
  exit 2
  ;;
esac
if ! [[ $first =~ ^[0-9]+$ && $runs =~ ^[1-9][0-9]*$ && $jobs =~ ^[1-9][0-9]*$ ]]; then
  echo "SWEEP_FIRST, SWEEP_RUNS and SWEEP_JOBS must be whole numbers" >&2
  exit 2
fi

# Knob draws from a 32-bit integer hash of the seed and a draw count, so a
# seed gives the same run on every machine and shell. The products are split
# into 16-bit halves to stay inside 64 bits. Each draw leaves its value in
# drawn, because a command substitution would not keep the count.
mixed=0
mix() {
  local h=$(($1 & 0xffffffff))
  h=$((h ^ (h >> 16)))
  h=$(((h * 0xca6b + (((h * 0x85eb) & 0xffff) << 16)) & 0xffffffff))
  h=$((h ^ (h >> 13)))
  h=$(((h * 0xae35 + (((h * 0xc2b2) & 0xffff) << 16)) & 0xffffffff))
  mixed=$((h ^ (h >> 16)))
}
base=0
count=0
drawn=0
draw() {
  count=$((count + 1))
  mix $((base + count * 0x9e3779b9))
  drawn=$((mixed % $1))
}

# Knobs of one seed, as the make variables of its command
knobs() {
  local seed=$1
  local test=${tests[$((seed % ${#tests[@]}))]}
  local mode channel kind sign ppm detect precode gray prbs step cell low other
  mix "$seed"
  base=$mixed
  count=0
  draw 3; mode=$drawn
  draw 3; channel=$drawn
  draw 8; kind=$drawn
  draw 2; sign=$((drawn ? 1 : -1))
  draw 401; ppm=$((drawn - 200))
  [ "$kind" = 0 ] && ppm=0
  [ "$kind" = 1 ] && ppm=$((sign * 200))
  draw 3; detect=$drawn
  draw 2; precode=$drawn
  draw 4; gray=$((drawn > 0))
  draw 4; prbs=$drawn
  draw 40; step=$(((drawn + 1) * sign))
  draw 181; low=$drawn
  draw 2; other=$drawn

  # At 144 symbols every test steps through the 27 cells of mode, reach and
  # -200, 0 and +200 ppm, one cell for each pass over the tests
  if [ "$size" = full ]; then
    cell=$(((seed / ${#tests[@]}) % 27))
    mode=$((cell % 3))
    channel=$((cell / 3 % 3))
    ppm=$(((cell / 9 - 1) * 200))
  fi

  # commit_tables commits MODE to nrz_26g, which restarts only from PAM4,
  # commit_precode and commit_inflight need precoding to change the data, and
  # the PRBS checks of soak take the transmitter to send PRBS31
  case $test in commit_tables | commit_precode | commit_inflight) mode=$((mode % 2)) ;; esac
  [ "$test" = soak ] && prbs=$((prbs / 2 * 3))

  # Precoding and Gray coding are PAM4 only
  if [ "$mode" = 2 ]; then
    precode=0
    gray=1
  fi
  local line="$test SEED=$seed"
  case $test in
    mode_switch)
      line="$line FROM=${modes[$mode]} TO=${modes[$(((mode + 1 + other) % 3))]}"
      ;;
    *) line="$line MODE=${modes[$mode]}" ;;
  esac
  [ "$test" = long_bringup ] || line="$line CHANNEL=${channels[$channel]}"

  # The ramp needs an offset to wrap at, and a step must end within 200 ppm
  case $test in
    pi_wrap_ramp)
      if [ "$ppm" = 0 ]; then
        ppm=$((step > 0 ? 100 : -100))
      elif [ "${ppm#-}" -lt 20 ]; then
        ppm=$((ppm < 0 ? -20 - low : 20 + low))
      fi
      ;;
    freq_step)
      if [ $((ppm + step)) -gt 200 ] || [ $((ppm + step)) -lt -200 ]; then step=$((-step)); fi
      line="$line STEP_PPM=$step"
      ;;
  esac
  line="$line PPM=$ppm"
  [ "$test" = detect_switch ] || line="$line DETECT=${detects[$detect]}"
  [ "$mode" = 2 ] || line="$line PRECODE=$precode GRAY=$gray"
  line="$line PRBS=$prbs"
  [ "$test" = soak ] && line="$line SOAK_OPS=400"
  echo "$line"
}

# Class of a finished run from its exit code and log: pass, data (wrong data
# with pcs_valid high), hang, late (a relock that came after its bound),
# other or crash, with a detail
classify() {
  local rc=$1 log=$2
  awk -v rc="$rc" '
    /^FAIL / {
      fails++
      name = $2; sub(/:$/, "", name)
      if (first == "") first = $0
      if (name !~ /_offset_data$/ &&
          ($0 ~ /(^|[^0-9.])[1-9][0-9]* (bit errors|slipped symbols|symbols lost)/ ||
           (name ~ /(_data|_slip|_no_slip|_first_blocks|_edge|_stream|_clean|_since_relock)$/ &&
            $0 ~ /(^|[^0-9.])[1-9][0-9]* errors/))) {
        if (data == "") data = $0
      }
      if (name == "watchdog" || (name ~ /_relock$/ && name !~ /_since_relock$/) ||
          name ~ /^flap_(late_signal|recover)$/ ||
          (name ~ /_lock$/ && name !~ /(prbs|soak_eye|irq_los)_lock$/)) {
        if (hang == "") hang = $0
      }
      if (name ~ /_relock_bound$/ && late == "") late = $0
    }
    { last = $0 }
    END {
      parsed = match(last, /^[0-9]+ passed, [0-9]+ failed$/)
      split(last, count, " ")
      if (!parsed || rc >= 124 || (rc == 0) != (count[3] == 0 && fails == 0) || count[1] + count[3] == 0) {
        reason = rc == 124 ? "killed by the time limit" : "exit " rc
        printf "crash\t%s, last line: %s\n", reason, substr(last, 1, 160)
      } else if (rc == 0) printf "pass\t%s\n", last
      else if (data != "") printf "data\t%s\n", substr(data, 1, 240)
      else if (hang != "") printf "hang\t%s\n", substr(hang, 1, 240)
      else if (late != "") printf "late\t%s\n", substr(late, 1, 240)
      else printf "other\t%s\n", substr(first, 1, 240)
    }' "$log"
}

# One run: the binary with the plusargs that make would give it, then its
# class. Logs of passing runs are removed.
run_one() {
  local seed=$1 line test args log rc result start=$SECONDS
  line=$(knobs "$seed")
  test=${line%% *}
  args=$(echo "${line#* }" | sed 's/\([A-Z_]*\)=/+\1=/g')
  log=$logs/${seed}_$test.log
  # shellcheck disable=SC2086
  timeout -k 10 "$run_limit" "$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" +TEST="$test" $args \
    >"$log" 2>&1
  rc=$?
  result=$(classify "$rc" "$log")
  printf '%s\t%s\t%s\tmake %s BUILD_SIZE=%s BUILD=%s %s\t%s\n' "$seed" "$test" "$result" "$test" "$size" \
    "$build" "${line#* }" $((SECONDS - start)) >"$log.result"
  echo "$rc" >"$log.rc"
  case "$result" in pass*) rm -f "$log" "$log.rc" ;; esac
}

if [ "$list_only" = 1 ]; then
  for seed in $(seq "$first" $((first + runs - 1))); do
    line=$(knobs "$seed")
    echo "make ${line%% *} BUILD_SIZE=$size BUILD=$build ${line#* }"
  done
  exit 0
fi

if [ ! -x "$binary" ]; then
  echo "no testbench at $binary" >&2
  exit 1
fi
rm -rf "$logs"
mkdir -p "$logs"
export -f knobs mix draw classify run_one
export binary size build logs run_limit
export tests_text="${tests[*]}" modes_text="${modes[*]}" channels_text="${channels[*]}" detects_text="${detects[*]}"
echo "sweep of $runs runs from seed $first at $size size, $jobs at a time, logs in $logs"
seq "$first" $((first + runs - 1)) | xargs -P "$jobs" -I{} bash -c '
  read -ra tests <<<"$tests_text"; read -ra modes <<<"$modes_text"
  read -ra channels <<<"$channels_text"; read -ra detects <<<"$detects_text"
  run_one {}'

# Failing runs by seed, then the tally by test and class
results=$logs/results.tsv
for seed in $(seq "$first" $((first + runs - 1))); do
  found=$(ls "$logs"/"${seed}"_*.log.result 2>/dev/null | head -1)
  if [ -n "$found" ]; then
    cat "$found"
  else
    line=$(knobs "$seed")
    printf '%s\t%s\tcrash\tno result written\tmake %s BUILD_SIZE=%s BUILD=%s %s\t0\n' "$seed" "${line%% *}" \
      "${line%% *}" "$size" "$build" "${line#* }"
  fi
done >"$results"
awk -F '\t' '$3 != "pass" { printf "%-5s %s\n      %s\n", toupper($3), $5, $4 }' "$results"
awk -F '\t' -v tests="${tests[*]}" '
  BEGIN { n = split(tests, order, " "); split("pass data hang late other crash", classes, " ") }
  { runs[$2]++; count[$2, $3]++; total[$3]++; all++; seconds[$2] += $6; busy += $6 }
  END {
    printf "\n%-17s %6s %6s %6s %6s %6s %6s %6s %9s\n", "test", "runs", "pass", "data", "hang", "late", "other",
      "crash", "seconds"
    for (i = 1; i <= n; i++) {
      t = order[i]
      if (!(t in runs)) continue
      printf "%-17s %6d", t, runs[t]
      for (c = 1; c <= 6; c++) printf " %6d", count[t, classes[c]]
      printf " %9d\n", seconds[t]
    }
    printf "%-17s %6d", "all", all
    for (c = 1; c <= 6; c++) printf " %6d", total[classes[c]]
    printf " %9d\n", busy
    exit total["pass"] != all
  }' "$results"
