#!/usr/bin/env bash
# Gate-level checks of the synthesized top for ASAP7.
# Usage: syn/gate.sh <build-dir>   (GATE_SIZE picks rtl/hrx_<size>.f, small by default)
# GATE_STEPS=top runs the closed-loop tests alone, and the script then fails
# because the reset check did not run. GATE_TESTS lists the closed-loop runs.
set -euo pipefail

build=${1:?build directory}
size=${GATE_SIZE:-small}
size_file=rtl/hrx_$size.f
out=$build/gate/$size
# One closed-loop run per word, a test name with optional knobs as plusargs
# (top_acquire+SEED=2+MODE=pam4_26g). GATE_TEST is the older one-name form.
tests=${GATE_TESTS:-${GATE_TEST:-top_acquire}}
# asap7 maps with syn/synth.tcl. generic stops at Yosys's own gates, for
# when abc cannot finish on the whole top.
mapping=${GATE_MAPPING:-asap7}
steps=" ${GATE_STEPS:-xcheck top} "
export TMPDIR=/tmp

fail() {
  echo "gate: $*" >&2
  exit 1
}

for run in $tests; do
  [[ $run =~ ^[a-z][a-z0-9_]*(\+[A-Z][A-Z0-9_]*=[A-Za-z0-9_.-]+)*$ ]] ||
    fail "GATE_TESTS word '$run' is not <test>+<KNOB>=<value>..."
done
[[ $tests =~ [^[:space:]] ]] || fail "GATE_TESTS names no test"

for tool in yosys iverilog vvp verilator; do
  command -v $tool > /dev/null || fail "$tool not found"
done
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
[[ -f $size_file ]] || fail "no file list $size_file for GATE_SIZE=$size"
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Liberty files, unpacked once as in syn/synth.sh
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"
libs=""
for lib in AO OA SIMPLE INVBUF; do
  src=$(ls "$lib_dir"/asap7sc7p5t_${lib}_RVT_SS_nldm_*.lib.gz)
  dst=$out/lib/$(basename "$src" .gz)
  [[ -s $dst ]] || gunzip -c "$src" > "$dst"
  libs+="$dst "
done
dff_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
macro_lib=$lib_dir/fakeram7_256x32.lib
macro_models=(dv/gate/fakeram7_256x32.v)

# Synthesis of the whole top with no black box
params=$(grep -o -- '-G[A-Z_]*=[0-9]*' "$size_file" | xargs)
size_value() {
  echo "$params" | tr ' ' '\n' | sed -n "s/^-G$1=//p"
}
symbols=$(size_value SYMBOLS)
adc_slices=$(size_value ADC_SLICES)
mlse_block=$(size_value MLSE_BLOCK)
acs_per_stage=$(size_value ACS_PER_STAGE)
[[ -n $symbols && -n $adc_slices && -n $mlse_block && -n $acs_per_stage ]] ||
  fail "$size_file does not set SYMBOLS, ADC_SLICES, MLSE_BLOCK and ACS_PER_STAGE"
sources=$(cat rtl/hrx_files.f)
case $mapping in
  asap7)
    synth_dir=$out/synth
    cell_models=("$stdcell"/*RVT*.v "$stdcell/empty.v")
    ;;
  generic)
    synth_dir=$out/generic
    cell_models=("$(yosys-config --datdir)/simcells.v")
    ;;
  *) fail "unknown GATE_MAPPING $mapping" ;;
esac
mkdir -p "$synth_dir"
netlist=$synth_dir/netlist.v
stale=0
[[ -s $netlist ]] || stale=1
for file in $sources $size_file syn/synth.tcl; do
  [[ $stale = 1 || $file -nt $netlist ]] && stale=1
done

# GATE_NETLIST checks a netlist made elsewhere, as it is
if [[ -n ${GATE_NETLIST:-} ]]; then
  netlist=$GATE_NETLIST
  synth_dir=$(dirname "$netlist")
  stale=0
fi
if [[ $stale = 1 && $mapping = asap7 ]]; then
  rm -f "$netlist"
  echo "gate: synthesizing hrx_top ($params), log in $synth_dir/yosys.log"
  HRX_TOP=hrx_top HRX_OUT=$synth_dir HRX_BLACKBOX= HRX_PERIOD=2604 HRX_PARAMS=$params \
    HRX_LIBS=$libs HRX_DFF_LIB=$dff_lib HRX_MACRO_LIBS=$macro_lib HRX_SOURCES=$(echo $sources) \
    /usr/bin/time -f '%e s %M kB' -o "$synth_dir/yosys.time" \
    yosys -q -l "$synth_dir/yosys.log" -c syn/synth.tcl > /dev/null ||
    fail "synthesis failed, see $synth_dir/yosys.log"
elif [[ $stale = 1 ]]; then
  rm -f "$netlist"
  echo "gate: synthesizing hrx_top ($params) to generic gates, log in $synth_dir/yosys.log"
  /usr/bin/time -f '%e s %M kB' -o "$synth_dir/yosys.time" \
    yosys -q -l "$synth_dir/yosys.log" -p "read_liberty -lib $macro_lib;
      read_slang --unroll-limit=100000 -DHRX_RAM_MACRO -I rtl/common $params \
      --top hrx_top $(echo $sources); hierarchy -check -top hrx_top;
      synth -top hrx_top -flatten -booth -noabc; setundef -zero; opt_clean -purge; check -assert;
      tee -q -o $synth_dir/stat.txt stat; write_verilog -noattr -noexpr $netlist;
      rename hrx_top hrx_top_netlist; write_verilog -noattr $synth_dir/netlist_expr.v" > /dev/null ||
    fail "synthesis failed, see $synth_dir/yosys.log"
fi
[[ -s $netlist ]] || fail "no netlist in $netlist"
grep -q '^module hrx_top(' "$netlist" || fail "no module hrx_top in $netlist"
# Every flop and latch must start unknown, so an initial value is a failure.
! grep -qw initial "$netlist" || fail "the netlist sets initial values"
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$synth_dir/stat.txt" || true)
echo "gate: $mapping netlist $netlist, ${cells:-unknown} cells"

# Reset from unknown state in Icarus with the cell models
xcheck="not run"
if [[ $steps = *" xcheck "* ]]; then
  xcheck_dir=$out/xcheck_$mapping
  mkdir -p "$xcheck_dir"
  log=$xcheck_dir/xcheck.log
  /usr/bin/time -v -o "$xcheck_dir/iverilog.memory" \
    iverilog -g2012 -o "$xcheck_dir/sim" -s hrx_gate_xcheck_tb \
    -P hrx_gate_xcheck_tb.Symbols="$symbols" -P hrx_gate_xcheck_tb.AdcSlices="$adc_slices" \
    dv/gate/hrx_gate_xcheck_tb.sv "$netlist" "${cell_models[@]}" "${macro_models[@]}" \
    > "$xcheck_dir/build.log" 2>&1 || fail "Icarus build failed, see $xcheck_dir/build.log"
  /usr/bin/time -v -o "$xcheck_dir/vvp.memory" vvp -n "$xcheck_dir/sim" > "$log" 2>&1 ||
    fail "Icarus run failed, see $log"
  grep -E '^(XCHECK|RESULT)' "$log" | head -25
  xcheck=fail
  grep -q '^PASS xcheck$' "$log" && grep -q '^RESULT xcheck' "$log" && xcheck=pass
fi
echo "gate: reset check $xcheck"

# Closed-loop test in Verilator on the netlist as written, with cell models
# built from Liberty and checked against the platform's
top="not run"
if [[ $steps = *" top "* ]]; then
  tb_dir=$out/tb_$mapping
  mkdir -p "$tb_dir"
  if [[ $mapping = generic ]]; then
    gate_sources=("$synth_dir/netlist_expr.v")
    [[ -s ${gate_sources[0]} && ! $netlist -nt ${gate_sources[0]} ]] ||
      fail "no expression netlist in ${gate_sources[0]}"
  else
    bash dv/gate/cells.sh "$tb_dir/cells" $libs $dff_lib || fail "the cell library failed its checks"
    # Short net and instance names, because Verilator's memory grows with them
    renamed=$tb_dir/netlist.v
    if [[ ! -s $renamed || $netlist -nt $renamed ]]; then
      rm -f "$renamed"
      /usr/bin/time -v -o "$tb_dir/rename.memory" \
        yosys -q -l "$tb_dir/rename.log" -p "read_verilog -lib $tb_dir/cells/cells.v;
        read_liberty -lib $macro_lib; read_verilog $netlist; hierarchy -check -top hrx_top;
        rename -hide hrx_top/w:* hrx_top/c:*; rename hrx_top hrx_top_netlist;
        write_verilog -noattr -noexpr -nohex -nodec $tb_dir/netlist_short.v" > /dev/null ||
        fail "renaming failed, see $tb_dir/rename.log"
      awk -v group=256 -v models="$tb_dir/cells/cells.v" -v copies="$tb_dir/cell_copies.v" \
        -f dv/gate/split_cells.awk "$tb_dir/netlist_short.v" > "$renamed" ||
        fail "could not spread the cells over copies"
      rm "$tb_dir/netlist_short.v"
    fi
    grep -q '^module hrx_top_netlist(' "$renamed" || fail "no module hrx_top_netlist in $renamed"
    gate_sources=("$renamed" "$tb_dir/cell_copies.v")
  fi
  binary=$tb_dir/Vhrx_tb
  stale=0
  [[ -x $binary ]] || stale=1
  for file in "${gate_sources[@]}" dv/gate/hrx_top_gate.sv dv/tb/*; do
    [[ $stale = 1 || $file -nt $binary ]] && stale=1
  done
  if [[ $stale = 1 ]]; then
    echo "gate: building the testbench on the netlist, log in $tb_dir/build.log"
    rm -f "$binary"
    # Every cell is inlined, so the C++ holds one flat module. We turn the DFG
    # pass off to keep the memory down, without having measured it on.
    /usr/bin/time -v -o "$tb_dir/verilator.memory" \
      verilator --cc --exe --main --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl/common -Idv/tb -DHRX_GATE \
      $params -DHRX_GATE_SYMBOLS="$symbols" -DHRX_GATE_ADC_SLICES="$adc_slices" \
      -DHRX_GATE_MLSE_BLOCK="$mlse_block" -DHRX_GATE_ACS_PER_STAGE="$acs_per_stage" \
      rtl/common/hrx_pkg.sv dv/gate/hrx_top_gate.sv "${gate_sources[@]}" "${macro_models[@]}" \
      dv/tb/hrx_tb.sv "$PWD/dv/tb/hrx_tb_model.cpp" "$PWD/dv/tb/hrx_tb_dpi.cpp" \
      --top-module hrx_tb --Mdir "$tb_dir" -o Vhrx_tb --output-split 20000 --output-groups 0 \
      -fno-dfg --stats -CFLAGS "-I$PWD/dv/tb" > "$tb_dir/build.log" 2>&1 ||
      fail "Verilator failed, see $tb_dir/build.log"
    /usr/bin/time -v -o "$tb_dir/make.memory" \
      make -C "$tb_dir" -f Vhrx_tb.mk -j 2 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 default \
      >> "$tb_dir/build.log" 2>&1 || fail "C++ build failed, see $tb_dir/build.log"
  fi

  # Each run as tb.mk starts it, SEED seeding Verilator too
  runs=0
  failures=0
  for run in $tests; do
    IFS=+ read -r -a fields <<< "$run"
    test_name=${fields[0]}
    seed=1
    plusargs=(+TEST="$test_name")
    for knob in "${fields[@]:1}"; do
      [[ $knob = SEED=* ]] && seed=${knob#SEED=}
      plusargs+=("+$knob")
    done
    label=${run//[+=]/_}
    label=${label,,}
    log=$tb_dir/$label.log
    status=0
    /usr/bin/time -v -o "$tb_dir/$label.memory" \
      "$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" "${plusargs[@]}" > "$log" 2>&1 ||
      status=$?
    grep -E '^(PASS|FAIL|RESULT)' "$log" | head -20
    result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1 || true)
    outcome=fail
    [[ $status = 0 && -n $result && $result =~ ^[1-9][0-9]*\ passed,\ 0\ failed$ ]] && outcome=pass
    echo "gate: $run on the netlist $outcome (${result:-no result line}, exit $status)"
    runs=$((runs + 1))
    [[ $outcome = pass ]] || failures=$((failures + 1))
  done
  top=fail
  [[ $failures = 0 ]] && top=pass
  echo "gate: closed loop on the netlist $top ($((runs - failures)) of $runs runs passed)"
fi
[[ $top != "not run" ]] || echo "gate: closed loop on the netlist not run"

[[ $xcheck = pass && $top = pass ]]
