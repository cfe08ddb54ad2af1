#!/usr/bin/env bash
# CI test list: the unit tests and the top-level runs, each at the size tb.mk gives it.
# A failing test that dv/known_issues.txt lists is reported but does not fail the run.
set -uo pipefail
build=${1:-build}
jobs=${TEST_JOBS:-$(nproc)}

# COVERAGE=1 builds every test instrumented in its own folder, and each run
# writes its data to dat/<test>.dat there for make coverage
coverage=${COVERAGE:-0}
tb_flags=()
if [ "$coverage" = 1 ]; then
  build=$build/coverage
  tb_flags=(COVERAGE=1 ${CCACHE_DIR:+CCACHE_DIR="$CCACHE_DIR"})
  mkdir -p "$build/dat"
fi
mkdir -p "$build/logs"

units="ffe tiadc mlse mlse_engine lvl pd lf seq out csr adapt adapt_engine mon"
top_full=$(make -s tb-tests-full)
top_reduced=$(make -s tb-tests-reduced)

# Runs of a listed test with other knobs, as name=test:plusarg:..., for cover
# points that no default run reaches, for the downward frequency step, for
# the other modes of the false-zone, wrong-lock and DETECT-commit tests, for
# the readout at -200 ppm, for the tracking target across the SNR range,
# for seeds that fail inside the operating conditions, for frequency steps
# on the clean channel, for the 26.5625 GBd tracking runs and for the climb
# after a forced loss of lock. A seed run
# gives the Verilator seed that make gives it, which is the seed.
variants="commit_tables_pam4_26g=commit_tables:+MODE=pam4_26g
reach_pam4_26g_short=reach:+MODE=pam4_26g:+CHANNEL=short:+PPM=200
freq_step_down=freq_step:+STEP_PPM=-40
false_zone_pam4_26g=false_zone:+MODE=pam4_26g
false_zone_nrz_26g=false_zone:+MODE=nrz_26g
wrong_lock_pam4_26g=wrong_lock:+MODE=pam4_26g
wrong_lock_nrz_26g=wrong_lock:+MODE=nrz_26g
commit_detect_all_pam4_26g=commit_detect_all:+MODE=pam4_26g
commit_detect_all_nrz_26g=commit_detect_all:+MODE=nrz_26g
acquire_minus_200ppm=top_acquire:+PPM=-200
acquire_hang_0ppm=top_acquire:+SEED=53149:+MODE=pam4_53g:+CHANNEL=mid:+PPM=0:+DETECT=dfe1:+PRBS=2:+verilator+seed+53149
nrz_valid_garbage=top_acquire:+SEED=48001:+MODE=nrz_26g:+CHANNEL=mid:+PPM=200:+DETECT=dfe1:+verilator+seed+48001
nrz_valid_garbage_short=top_acquire:+SEED=38147:+MODE=nrz_26g:+CHANNEL=short:+PPM=-200:+DETECT=slicer:+verilator+seed+38147
los_relock_late_pam4=soak:+SEED=45106:+MODE=pam4_53g:+CHANNEL=mid:+PPM=200:+PRECODE=1:+SOAK_OPS=101:+verilator+seed+45106
los_relock_late_nrz=soak:+SEED=53142:+MODE=nrz_26g:+CHANNEL=short:+PPM=200:+SOAK_OPS=47:+verilator+seed+53142
long_26g_first_climb=long_bringup:+SEED=901169:+MODE=pam4_26g:+PPM=200:+DETECT=mlse:+PRECODE=0:+GRAY=0:+PRBS=1:+verilator+seed+901169
soak_slicer_lol=soak:+SEED=33130:+MODE=nrz_26g:+CHANNEL=mid:+PPM=-161:+SOAK_OPS=73:+verilator+seed+33130
lock_bit_acquire=top_acquire:+SEED=516:+CHANNEL=mid:+PPM=0:+verilator+seed+516
lock_bit_relock_short=relock_reload:+SEED=7314:+CHANNEL=short:+PPM=0:+verilator+seed+7314
lock_bit_relock_mid=relock_reload:+SEED=58126:+CHANNEL=mid:+PPM=200:+verilator+seed+58126
timeout_relock_short=relock_reload:+SEED=902893:+MODE=pam4_53g:+CHANNEL=short:+PPM=-39:+DETECT=mlse:+PRECODE=1:+GRAY=1:+PRBS=1:+verilator+seed+902893
timeout_relock_preset_1000144=relock_reload:+SEED=1000144:+MODE=pam4_53g:+CHANNEL=short:+PPM=-93:+DETECT=slicer:+PRECODE=0:+GRAY=1:+PRBS=3:+verilator+seed+1000144
timeout_relock_preset_1005100=relock_reload:+SEED=1005100:+MODE=pam4_53g:+CHANNEL=short:+PPM=-121:+DETECT=dfe1:+PRECODE=1:+GRAY=1:+PRBS=0:+verilator+seed+1005100
timeout_relock_preset_1005814=relock_reload:+SEED=1005814:+MODE=pam4_53g:+CHANNEL=short:+PPM=-17:+DETECT=mlse:+PRECODE=0:+GRAY=1:+PRBS=3:+verilator+seed+1005814
timeout_relock_preset_1006213=relock_reload:+SEED=1006213:+MODE=pam4_53g:+CHANNEL=short:+PPM=-200:+DETECT=slicer:+PRECODE=1:+GRAY=0:+PRBS=0:+verilator+seed+1006213
timeout_relock_preset_1006234=relock_reload:+SEED=1006234:+MODE=pam4_53g:+CHANNEL=short:+PPM=-171:+DETECT=dfe1:+PRECODE=0:+GRAY=1:+PRBS=2:+verilator+seed+1006234
timeout_relock_preset_1007830=relock_reload:+SEED=1007830:+MODE=pam4_53g:+CHANNEL=short:+PPM=-51:+DETECT=dfe1:+PRECODE=0:+GRAY=0:+PRBS=2:+verilator+seed+1007830
timeout_relock_preset_9000535=relock_reload:+SEED=9000535:+MODE=pam4_53g:+CHANNEL=short:+PPM=-20:+DETECT=slicer:+PRECODE=1:+GRAY=1:+PRBS=3:+verilator+seed+9000535
timeout_relock_preset_9004147=relock_reload:+SEED=9004147:+MODE=pam4_53g:+CHANNEL=short:+PPM=22:+DETECT=slicer:+PRECODE=1:+GRAY=1:+PRBS=3:+verilator+seed+9004147
timeout_relock_preset_9006520=relock_reload:+SEED=9006520:+MODE=pam4_53g:+CHANNEL=short:+PPM=-184:+DETECT=slicer:+PRECODE=0:+GRAY=0:+PRBS=2:+verilator+seed+9006520
timeout_relock_preset_1006108=relock_reload:+SEED=1006108:+MODE=pam4_53g:+CHANNEL=short:+PPM=-106:+DETECT=slicer:+PRECODE=0:+GRAY=1:+PRBS=0:+verilator+seed+1006108
timeout_relock_preset_1007578=relock_reload:+SEED=1007578:+MODE=pam4_53g:+CHANNEL=short:+PPM=-183:+DETECT=slicer:+PRECODE=1:+GRAY=1:+PRBS=3:+verilator+seed+1007578
ppm_readout_walk_26g=commit_ffe_main:+SEED=1000661:+MODE=pam4_26g:+CHANNEL=short:+PPM=-183:+DETECT=dfe1:+PRECODE=1:+GRAY=1:+PRBS=1:+verilator+seed+1000661
walk_26g_prbs7=top_acquire:+SEED=11:+MODE=pam4_26g:+CHANNEL=short:+PPM=0:+DETECT=dfe1:+PRECODE=1:+GRAY=1:+PRBS=1:+DATA_CYCLES=60000:+verilator+seed+11
ppm_readout_settle_nrz=reset_lane:+SEED=2000234:+MODE=nrz_26g:+CHANNEL=short:+PPM=200:+DETECT=dfe1:+PRBS=0:+verilator+seed+2000234
nrz_relock_lobe_hold=soak:+SEED=1005120:+MODE=nrz_26g:+CHANNEL=mid:+PPM=154:+DETECT=dfe1:+PRBS=3:+SOAK_OPS=229:+verilator+seed+1005120
flap_late_26g_mid=sigdet_flap:+SEED=9004300:+MODE=pam4_26g:+CHANNEL=mid:+PPM=-166:+DETECT=mlse:+PRECODE=0:+GRAY=1:+PRBS=3:+verilator+seed+9004300
flap_late_26g_mid_slicer=sigdet_flap:+SEED=9004804:+MODE=pam4_26g:+CHANNEL=mid:+PPM=-149:+DETECT=slicer:+PRECODE=1:+GRAY=0:+PRBS=3:+verilator+seed+9004804
los_relock_26g_long=soak:+SEED=9001731:+MODE=pam4_26g:+CHANNEL=long:+PPM=-154:+DETECT=mlse:+PRECODE=1:+GRAY=1:+PRBS=0:+SOAK_OPS=200:+verilator+seed+9001731
los_relock_26g_long_dfe1=soak:+SEED=9004461:+MODE=pam4_26g:+CHANNEL=long:+PPM=-9:+DETECT=dfe1:+PRECODE=1:+GRAY=1:+PRBS=3:+SOAK_OPS=254:+verilator+seed+9004461
long_26g_climb_plus=long_bringup:+SEED=2000288:+MODE=pam4_26g:+PPM=200:+DETECT=mlse:+PRECODE=1:+GRAY=0:+PRBS=1:+verilator+seed+2000288
long_26g_climb_minus=long_bringup:+SEED=2000414:+MODE=pam4_26g:+PPM=-200:+DETECT=dfe1:+PRECODE=1:+GRAY=1:+PRBS=0:+verilator+seed+2000414
timeout_climb_preset=timeout_climb:+SEED=2:+MODE=pam4_53g:+CHANNEL=short:+PPM=200:+SNR=31:+MAIN_TAP=150:+verilator+seed+2
ramp_hold_pam4_26g=ramp_hold:+SEED=1:+MODE=pam4_26g:+CHANNEL=short:+PPM=0:+SNR=31:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+DATA_CYCLES=12000:+verilator+seed+1
ramp_hold_nrz_26g=ramp_hold:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+PPM=0:+SNR=31:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+DATA_CYCLES=6000:+verilator+seed+1
timeout_climb_preset_minus=timeout_climb:+SEED=1:+MODE=pam4_53g:+CHANNEL=short:+PPM=-123:+SNR=31:+MAIN_TAP=150:+verilator+seed+1
preset_timeout_plus123=timeout_climb:+SEED=1:+MODE=pam4_53g:+CHANNEL=short:+PPM=123:+SNR=31:+MAIN_TAP=150:+FORCE_TIMEOUT=1:+verilator+seed+1
preset_timeout_minus200=timeout_climb:+SEED=1:+MODE=pam4_53g:+CHANNEL=short:+PPM=-200:+SNR=31:+MAIN_TAP=150:+FORCE_TIMEOUT=1:+verilator+seed+1
preset_timeout_minus123=timeout_climb:+SEED=1:+MODE=pam4_53g:+CHANNEL=short:+PPM=-123:+SNR=31:+MAIN_TAP=150:+FORCE_TIMEOUT=1:+verilator+seed+1
timeout_climb_nrz=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+PPM=-200:+SNR=31:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+verilator+seed+1
nrz_climb_ideal_adc=nrz_acquire:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+PPM=-200:+SNR=200:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+verilator+seed+1
nrz_climb_noiseless_minus200=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+PPM=-200:+SNR=200:+verilator+seed+1
nrz_climb_noiseless_plus100=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+PPM=100:+SNR=200:+verilator+seed+1
nrz_climb_noiseless_plus200=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+PPM=200:+SNR=200:+verilator+seed+1
nrz_climb_012lsb_plus100=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+PPM=100:+SNR=50:+verilator+seed+1
nrz_climb_022lsb_minus200=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+PPM=-200:+SNR=45:+verilator+seed+1
nrz_climb_022lsb_plus200=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+PPM=200:+SNR=45:+verilator+seed+1
nrz_climb_04lsb_minus200=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+PPM=-200:+SNR=39.82:+verilator+seed+1
nrz_climb_04lsb_plus200=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+PPM=200:+SNR=39.82:+verilator+seed+1
nrz_preset_timeout_plus148=timeout_climb:+SEED=1:+MODE=nrz_26g:+CHANNEL=short:+MISMATCH=0:+MAIN_TAP=114:+PPM=148:+SNR=33.8:+FORCE_TIMEOUT=1:+verilator+seed+1
tiadc_offset_mismatch=tiadc_offset:+ADC_OFFSET=0:+MISMATCH=2
walk_26g_prbs7_taps=top_acquire:+SEED=11:+MODE=pam4_26g:+CHANNEL=short:+PPM=0:+SNR=31:+DETECT=dfe1:+PRECODE=1:+GRAY=1:+PRBS=1:+MAIN_TAP=113:+PRE1=6:+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1:+DATA_CYCLES=20000:+verilator+seed+11
sj_clean_42db=top_sj:+CHANNEL=clean:+SNR=200:+PPM=200
sj_clean_40db=top_sj:+CHANNEL=clean:+SNR=43.28:+PPM=200
sj_clean_40db_minus=top_sj:+CHANNEL=clean:+SNR=43.28:+PPM=-200
sj_clean_32db=top_sj:+CHANNEL=clean:+SNR=32.45:+PPM=200
sj_mid_25db=top_sj:+CHANNEL=mid:+SNR=25.16:+MAIN_TAP=193:+PPM=200
sj_mid_25db_minus=top_sj:+CHANNEL=mid:+SNR=25.16:+MAIN_TAP=193:+PPM=-200
lock_margin_noise_pam4_26g=lock_margin_noise:+MODE=pam4_26g
lock_margin_noise_nrz_26g=lock_margin_noise:+MODE=nrz_26g
lock_margin_low_snr_preset=lock_margin_low_snr:+CHANNEL=mid:+MAIN_TAP=193
lock_margin_low_snr_long=lock_margin_low_snr:+CHANNEL=long
lock_margin_low_snr_pam4_26g=lock_margin_low_snr:+MODE=pam4_26g:+CHANNEL=mid
lock_margin_low_snr_pam4_26g_long=lock_margin_low_snr:+MODE=pam4_26g:+CHANNEL=long
lock_margin_low_snr_nrz_26g=lock_margin_low_snr:+MODE=nrz_26g:+CHANNEL=mid
lock_margin_low_snr_nrz_26g_long=lock_margin_low_snr:+MODE=nrz_26g:+CHANNEL=long
freq_step_clean_26_down=freq_step:+CHANNEL=clean:+FFE_TAPS=-26,5,-1:+ADC_SNR=25.57:+PPM=26:+STEP_PPM=-40
freq_step_clean_22_up=freq_step:+CHANNEL=clean:+FFE_TAPS=-26,5,-1:+ADC_SNR=25.57:+PPM=22:+STEP_PPM=40
freq_step_clean_m20_up=freq_step:+CHANNEL=clean:+FFE_TAPS=-26,5,-1:+ADC_SNR=25.57:+PPM=-20:+STEP_PPM=40
freq_step_clean_23_down=freq_step:+CHANNEL=clean:+FFE_TAPS=-26,5,-1:+ADC_SNR=25.57:+PPM=23:+STEP_PPM=-40
sj_pam4_26g=top_sj:+MODE=pam4_26g:+SJ_BOUND=0.1447:+SJ_ERRORS=1
sj_nrz_26g=top_sj:+MODE=nrz_26g:+SJ_BOUND=0.1048:+SJ_ERRORS=0
lol_relock_nrz_long=lol_relock:+SEED=1:+MODE=nrz_26g:+CHANNEL=long:+PPM=74:+SNR=33.67:+MAIN_TAP=139:+verilator+seed+1
tiadc_trims_common=tiadc_trims:+CHANNEL=clean:+SNR=43.28:+FFE_TAPS=-26,5,-1:+ADC_OFFSET=-2:+MISMATCH=0:+DATA_CYCLES=200000
tiadc_trims_plus=tiadc_trims:+CHANNEL=clean:+SNR=43.28:+FFE_TAPS=-26,5,-1:+ADC_OFFSET=2.5:+DATA_CYCLES=300000
tiadc_trims_spread=tiadc_trims:+CHANNEL=clean:+SNR=43.28:+FFE_TAPS=-26,5,-1:+MISMATCH=2:+DATA_CYCLES=300000"
top_full="$top_full long_26g_climb_plus long_26g_climb_minus"
# Loop faults at 144 symbols: the climb after a timeout from the tap preset,
# the NRZ first climb, the ramp of the operating conditions at 26.5625 GBd
# and the PRBS7 walk
top_full="$top_full timeout_climb_preset timeout_climb_nrz ramp_hold_pam4_26g ramp_hold_nrz_26g"
top_full="$top_full walk_26g_prbs7_taps"
# The NRZ first climb with ideal ADC slices and no noise
top_full="$top_full nrz_climb_ideal_adc"
# The first climb from the preset made to time out by a short SEQ_WATCHDOG
top_full="$top_full preset_timeout_plus123 preset_timeout_minus200"
# The NRZ first climb of the short channel from its programmed taps at the
# low noise end of the SNR range, and the climb after a forced timeout from
# the preset, both with an ADC without slice mismatch
top_full="$top_full nrz_climb_noiseless_minus200 nrz_climb_noiseless_plus100 nrz_climb_noiseless_plus200"
top_full="$top_full nrz_climb_012lsb_plus100 nrz_climb_022lsb_minus200 nrz_climb_022lsb_plus200"
top_full="$top_full nrz_climb_04lsb_minus200 nrz_climb_04lsb_plus200 nrz_preset_timeout_plus148"
top_reduced="$top_reduced timeout_climb_preset_minus preset_timeout_minus123"
top_reduced="$top_reduced commit_tables_pam4_26g reach_pam4_26g_short freq_step_down"
top_reduced="$top_reduced false_zone_pam4_26g false_zone_nrz_26g wrong_lock_pam4_26g wrong_lock_nrz_26g"
top_reduced="$top_reduced commit_detect_all_pam4_26g commit_detect_all_nrz_26g acquire_minus_200ppm"
top_reduced="$top_reduced acquire_hang_0ppm nrz_valid_garbage nrz_valid_garbage_short"
top_reduced="$top_reduced los_relock_late_pam4 los_relock_late_nrz long_26g_first_climb soak_slicer_lol"
top_reduced="$top_reduced lock_bit_acquire lock_bit_relock_short lock_bit_relock_mid timeout_relock_short"
# The relock after a forced timeout from the tap preset on the short reach
top_reduced="$top_reduced timeout_relock_preset_1000144 timeout_relock_preset_1005100 timeout_relock_preset_1005814 timeout_relock_preset_1006213"
top_reduced="$top_reduced timeout_relock_preset_1006234 timeout_relock_preset_1007830 timeout_relock_preset_9000535 timeout_relock_preset_9004147"
top_reduced="$top_reduced timeout_relock_preset_9006520 timeout_relock_preset_1006108 timeout_relock_preset_1007578"
top_reduced="$top_reduced ppm_readout_walk_26g walk_26g_prbs7"
top_full="$top_full ppm_readout_settle_nrz"
top_full="$top_full sj_clean_42db sj_clean_40db sj_clean_40db_minus sj_clean_32db sj_mid_25db"
top_full="$top_full sj_mid_25db_minus"
top_reduced="$top_reduced nrz_relock_lobe_hold"
# pam4_26g climbs of the release range that hung before the lobe hold of
# PHASE below 144 symbols: the first climb of a late signal on the mid
# reach, and the relock after a short loss of signal on the long reach
top_reduced="$top_reduced flap_late_26g_mid flap_late_26g_mid_slicer"
top_reduced="$top_reduced los_relock_26g_long los_relock_26g_long_dfe1"
# Steps of 40 ppm on the clean channel at 25.6 dB at the ADC, and the
# 26.5625 GBd tracking runs held to their listed figures
top_full="$top_full freq_step_clean_26_down freq_step_clean_22_up freq_step_clean_m20_up"
top_full="$top_full freq_step_clean_23_down sj_pam4_26g sj_nrz_26g"
# Offset trims with random slice offsets, beside the common offset of the
# default run
top_reduced="$top_reduced tiadc_offset_mismatch"
# The margin check of the lock monitor: noise raised on a locked lane in the
# other modes, and good locks at 25 dB at the ADC on the mid and long reaches
top_reduced="$top_reduced lock_margin_noise_pam4_26g lock_margin_noise_nrz_26g"
top_reduced="$top_reduced lock_margin_low_snr_preset lock_margin_low_snr_long"
top_reduced="$top_reduced lock_margin_low_snr_pam4_26g lock_margin_low_snr_pam4_26g_long"
top_reduced="$top_reduced lock_margin_low_snr_nrz_26g lock_margin_low_snr_nrz_26g_long"
# The climb after a loss of lock forced through the lock registers, nrz_26g
# on the long reach
top_full="$top_full lol_relock_nrz_long"
top_reduced="$top_reduced lol_relock_nrz_long"
# Offset trims with a common ADC offset, alone, on top of the default
# spread, and with a spread of 3 LSB
top_reduced="$top_reduced tiadc_trims_common tiadc_trims_plus tiadc_trims_spread"

# The checks that a run's entry in dv/known_issues.txt excuses, one a line:
# the names after checks= on the line that starts with the run's name
excused() {
  awk -v run="$1" '$1 == run {
    for (i = 2; i <= NF; i++) if ($i ~ /^checks=/) {
      n = split(substr($i, 8), names, ",")
      for (j = 1; j <= n; j++) print names[j]
    }
  }' dv/known_issues.txt
}

# The checks that a failing run failed, one a line: the name after FAIL on
# each testbench line ("unnamed" for a FAIL line without a name and colon),
# "result" for a log without its count line, and "exit" for a nonzero exit
# that no failed check explains
failed_checks() {
  local log=$1 rc=$2 result=$3
  awk -v result="$result" -v rc="$rc" '
    /^FAIL / {
      if (match($0, /^FAIL [A-Za-z0-9_.-]+:/)) print substr($0, 6, RLENGTH - 6)
      else print "unnamed"
      named = 1
    }
    END {
      if (result == "") print "result"
      else if (!named && rc != 0) print "exit"
    }' "$log" 2>/dev/null | sort -u
}

# A failing run is known when its entry names every check it failed
known() {
  local name=$1 log=$2 rc=$3 result=$4
  local allowed unexcused
  allowed=$(excused "$name")
  [ -n "$allowed" ] || return 1
  unexcused=$(failed_checks "$log" "$rc" "$result" | grep -vxF -f <(printf '%s\n' "$allowed"))
  [ -z "$unexcused" ] || { echo "$unexcused" | tr '\n' ' ' >"$log.unexcused"; return 1; }
}

# Wall, user and system seconds of each build and run, from the last line
# because time puts a line about a failing exit code ahead of its figures
timed() {
  local record=$1
  shift
  /usr/bin/time -f '%e %U %S' -o "$record" "$@"
}
export -f timed
figures() {
  [ -f "$1" ] && tail -1 "$1" || echo "- - -"
}

run_args() {
  local entry
  for entry in $variants; do
    if [ "${entry%%=*}" = "$1" ]; then
      entry=${entry#*=}
      echo "+TEST=${entry//:/ }"
      return
    fi
  done
  echo "+TEST=$1"
}

run_top() {
  local size=$1
  local test=$2
  local bin=$build/tb_$size/Vhrx_tb
  local log=$build/logs/${test}_$size.log
  local output=()
  if [ "$coverage" = 1 ]; then
    rm -f "$build/dat/${test}_$size.dat"
    output=(+verilator+coverage+file+"$build/dat/${test}_$size.dat")
  fi
  # A variant may name its own Verilator seed, which sets the values that
  # +verilator+rand+reset+2 gives the flops without reset
  local args=()
  local random_seed=+verilator+seed+1
  local arg
  for arg in $(run_args "$test"); do
    case "$arg" in
      +verilator+seed+*) random_seed=$arg ;;
      *) args+=("$arg") ;;
    esac
  done
  if [ -x "$bin" ]; then
    local start=$SECONDS
    timed "$log.time" "$bin" +verilator+rand+reset+2 "$random_seed" "${output[@]}" "${args[@]}" >"$log" 2>&1
    echo $? >"$log.rc"
    echo $((SECONDS - start)) >"$log.seconds"
  else
    echo "testbench did not build" >"$log"
    echo 1 >"$log.rc"
  fi
}
export -f run_top run_args
export build coverage variants

# The long runs start first, so that none of them is left alone at the end
slow_first="ts_relock adapt_converge pi_wrap_ramp mon_bringup soak"
by_length() {
  local test
  for test in $slow_first; do
    case " $* " in *" $test "*) echo "$test" ;; esac
  done
  for test in "$@"; do
    case " $slow_first " in *" $test "*) ;; *) echo "$test" ;; esac
  done
}

# Each top-level binary builds while the unit tests run, and its runs start
# as soon as it exists
top_size() {
  local size=$1
  shift
  timed "$build/logs/tb_build_$size.time" make -s tb-build BUILD="$build" BUILD_SIZE="$size" TB_JOBS=2 "${tb_flags[@]}" \
    >"$build/logs/tb_build_$size.log" 2>&1
  by_length "$@" | xargs -P "$jobs" -I{} bash -c 'run_top "$0" {}' "$size"
}
top_size full $top_full &
top_size reduced $top_reduced &

printf '%s\n' $units | xargs -P "$jobs" -I{} sh -c \
  "JOBS=2 bash dv/run_unit.sh {} '$build' > '$build/logs/unit_{}.log' 2>&1; echo \$? > '$build/logs/unit_{}.rc'"
wait

passed=0
failed=0
unexpected=0
[ "$coverage" = 0 ] || : >"$build/dat/runs.txt"
record() {
  local name=$1 rc=$2 detail=$3 log=${4:-/dev/null} result=${5:-}
  [ "$coverage" = 0 ] || echo "$name $rc" >>"$build/dat/runs.txt"
  if [ "$rc" = 0 ]; then
    passed=$((passed + 1))
    echo "PASS  $name  $detail"
  else
    failed=$((failed + 1))
    if known "$name" "$log" "$rc" "$result"; then
      echo "FAIL  $name  (known issue: $(excused "$name" | tr '\n' ' '))  $detail"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL  $name  $detail"
      [ -s "$log.unexcused" ] && echo "      not excused: $(cat "$log.unexcused")"
    fi
  fi
}

for unit in $units; do
  rc=$(cat "$build/logs/unit_$unit.rc" 2>/dev/null || echo 1)
  record "unit_$unit" "$rc" "$(grep -E '^unit_' "$build/logs/unit_$unit.log" | tr '\n' ' ')" \
    "$build/logs/unit_$unit.log" "$(grep -E '^unit_' "$build/logs/unit_$unit.log")"
done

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
    record "${test}_$size" "$rc" "$(grep -E '^RESULT' "$log" | tr '\n' ' ') ${result:-no result line} (${seconds} s)" \
      "$log" "$result"
  done
done

# Times of every build and run (wall, user, system seconds)
{
  for size in full reduced; do
    echo "tb_build_$size $(figures "$build/logs/tb_build_$size.time")"
  done
  for unit in $units; do
    for dir in "$build"/unit_${unit}_s*; do
      [ -d "$dir" ] || continue
      name=$(basename "$dir")
      echo "${name}_build $(figures "$dir/build.time")"
      echo "${name}_run $(figures "$dir/run.time")"
    done
  done
  for size in full reduced; do
    list=$top_full
    [ "$size" = reduced ] && list=$top_reduced
    for test in $list; do
      echo "${test}_$size $(figures "$build/logs/${test}_$size.log.time")"
    done
  done
} >"$build/logs/times.txt"
awk '$2 != "-" { wall += $2; cpu += $3 + $4 } END { printf "test times: %.0f s of CPU, %.0f s summed wall, in %s\n", cpu, wall, FILENAME }' \
  "$build/logs/times.txt"

echo "$passed passed, $failed failed"
[ "$unexpected" = 0 ]
