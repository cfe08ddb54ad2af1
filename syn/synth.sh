#!/usr/bin/env bash
# Per-unit synthesis and timing for ASAP7.
# Usage: syn/synth.sh <build-dir> [unit ...]   (SYNTH_JOBS Yosys jobs at a time)
set -euo pipefail

build=${1:?build directory}
only=${*:2}
jobs=${SYNTH_JOBS:-2}
out=$build/synth
export TMPDIR=/tmp

# Units: name, top module file, parameters beyond the build's. Inside another
# unit a unit is a black box. Timing runs in this order, so a contained unit
# must come before its parent.
units_table() {
  cat <<'TABLE'
ffe_slice    rtl/ffe/hrx_ffe_slice.sv
mlse_slicer  rtl/mlse/hrx_mlse_slicer.sv
mlse_dfe_cell rtl/mlse/hrx_mlse_dfe_cell.sv
mlse_dfe_group rtl/mlse/hrx_mlse_dfe_group.sv
mlse_dfe     rtl/mlse/hrx_mlse_dfe.sv
ffe          rtl/ffe/hrx_ffe.sv
lf           rtl/lf/hrx_lf.sv
lvl_error    rtl/lvl/hrx_lvl_error.sv
lvl_sign_sum rtl/lvl/hrx_lvl_sign_sum.sv
lvl_near     rtl/lvl/hrx_lvl_near.sv
lvl          rtl/lvl/hrx_lvl.sv
mlse_step    rtl/mlse/hrx_mlse_step.sv
mlse_engine  rtl/mlse/hrx_mlse_engine.sv
mlse_window  rtl/mlse/hrx_mlse_window.sv
mlse         rtl/mlse/hrx_mlse.sv
tiadc        rtl/tiadc/hrx_tiadc.sv
pd           rtl/pd/hrx_pd.sv
seq          rtl/seq/hrx_seq.sv
csr          rtl/csr/hrx_csr.sv
out          rtl/out/hrx_out.sv
adapt        rtl/adapt/hrx_adapt.sv
mon          rtl/mon/hrx_mon.sv
top          rtl/top/hrx_top.sv
TABLE
}

expand_units() {
  local name path extra
  while read -r name path extra; do
    [[ -f $path ]] || { echo "synth: no file $path for $name" >&2; exit 1; }
    echo "$name $(basename "$path" .sv) $path${extra:+ $extra}"
  done < <(units_table)
}

table=$(expand_units)
mapfile -t units <<< "$table"
mapfile -t all_units <<< "$table"
modules=$(printf '%s\n' "${units[@]}" | awk '{print $2}' | xargs)
if [[ -n $only ]]; then
  for name in $only; do
    printf '%s\n' "${units[@]}" | awk -v u="$name" '$1 == u' | grep -q . ||
      { echo "synth: no unit $name" >&2; exit 1; }
  done
  mapfile -t units < <(printf '%s\n' "${units[@]}" | awk -v u=" $only " 'index(u, " " $1 " ")')
fi

# Liberty files, unpacked once because abc reads plain text only
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"
libs=""
for lib in AO OA SIMPLE INVBUF; do
  src=$(ls "$lib_dir"/asap7sc7p5t_${lib}_RVT_SS_nldm_*.lib.gz)
  dst=$out/lib/$(basename "$src" .gz)
  [[ -s $dst ]] || gunzip -c "$src" > "$dst"
  libs+="$dst "
done
export HRX_LIBS=$libs
export HRX_DFF_LIB=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
export HRX_MACRO_LIBS=$lib_dir/fakeram7_256x32.lib
export HRX_PERIOD=2604

# Parameters from the shipped file list, full size unless BUILD_SIZE=reduced
params=$(grep -o -- '-G[A-Z_]*=[0-9]*' "rtl/hrx_${BUILD_SIZE:-full}.f" | xargs)

# Source list, with unit files not yet in the list added
sources=$(cat rtl/hrx_files.f)
for unit in "${units[@]}"; do
  set -- $unit
  grep -qx "$3" rtl/hrx_files.f || sources+=" $3"
done
export HRX_SOURCES=$sources

synth_unit() {
  local name=$1 module=$2 path=$3 dir=$out/$1 gparams="" param
  mkdir -p "$dir"
  rm -f "$dir"/{netlist.v,stat.txt,sta.txt,timing.txt,endpoints.txt,model.lib}
  for param in $params ${*:4}; do
    local key=${param#-G}
    key=${key%%=*}
    grep -Eq "parameter +int +$key\b" "$path" && gparams+=" $param"
  done
  echo "synth: $name ($module$gparams)"
  HRX_TOP=$module HRX_PARAMS=$gparams HRX_OUT=$dir \
    HRX_BLACKBOX=$(echo " $modules " | sed "s/ $module / /" | xargs) \
    /usr/bin/time -f '%e s %M kB' -o "$dir/yosys.time" \
    yosys -q -l "$dir/yosys.log" -c syn/synth.tcl > /dev/null || {
    echo "synth: yosys failed for $name, see $dir/yosys.log" >&2
    return 1
  }
}
# Instances of other units and macros in each unit of the table, for the
# lane's figure. Only elaboration, so a unit has its counts before its own
# synthesis has a figure.
count_unit() {
  local name=$1 module=$2 path=$3 file=$out/instances/$1.txt gparams="" param source
  if [[ -s $file ]]; then
    local stale=0
    for source in $HRX_SOURCES rtl/hrx_${BUILD_SIZE:-full}.f; do
      [[ $source -nt $file ]] && stale=1
    done
    [[ $stale = 0 ]] && return 0
  fi
  rm -f "$file"
  for param in $params ${*:4}; do
    local key=${param#-G}
    key=${key%%=*}
    grep -Eq "parameter +int +$key\b" "$path" && gparams+=" $param"
  done
  local blackbox_args=""
  for other in $(echo " $modules " | sed "s/ $module / /"); do
    blackbox_args+=" --blackboxed-module $other"
  done
  local script="read_liberty -lib $HRX_MACRO_LIBS; read_slang --unroll-limit=100000"
  script+=" -DHRX_RAM_MACRO -I rtl/common $gparams $blackbox_args --top $module $(echo $HRX_SOURCES);"
  script+=" hierarchy -top $module; flatten; tee -q -o $file.tmp stat"
  yosys -q -l "$out/instances/$name.log" -p "$script" > /dev/null || {
    echo "synth: instance count failed for $name, see $out/instances/$name.log" >&2
    return 1
  }
  mv "$file.tmp" "$file"
}

export -f synth_unit count_unit
export out params modules

# Instance counts, and with SYNTH_LANE_ONLY set only the lane's figure from
# the results already in the folder
status=0
mkdir -p "$out/instances"
printf '%s\n' "${all_units[@]}" | xargs -P "$jobs" -L 1 bash -c 'count_unit "$@"' _ || status=1
lane() {
  python3 syn/report.py --lane "$out" $(printf '%s\n' "${all_units[@]}" | awk '{print $1}')
}
if [[ -n ${SYNTH_LANE_ONLY:-} ]]; then
  lane || status=1
  exit $status
fi

# Yosys jobs in parallel, then timing for each unit
printf '%s\n' "${units[@]}" | xargs -P "$jobs" -L 1 bash -c 'synth_unit "$@"' _ || status=1

for unit in "${units[@]}"; do
  set -- $unit
  dir=$out/$1
  [[ -s $dir/netlist.v ]] || continue
  HRX_TOP=$2 HRX_OUT=$dir sta -no_init -no_splash -exit syn/sta.tcl > "$dir/sta.log" 2>&1 || {
    echo "synth: sta failed for $1, see $dir/sta.log" >&2
    status=1
  }
done

python3 syn/report.py "$out" $(printf '%s\n' "${units[@]}" | awk '{print $1}') || status=1
# The lane's figure needs every unit, so only a run of the whole table fails on it
if [[ -z $only ]]; then
  lane || status=1
else
  lane || true
fi
exit $status
