# Closed-loop top-level testbench: one Verilator binary per build size,
# the test is chosen at run time by plusargs.

TB_JOBS ?= 2
TB_DIR := $(BUILD)/tb_$(BUILD_SIZE)
TB_BIN := $(TB_DIR)/Vhrx_tb
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.cpp dv/tb/*.h)
TB_CPP := dv/tb/hrx_tb_model.cpp dv/tb/hrx_tb_dpi.cpp
TB_LIBRARY := $(addprefix -y ,$(sort $(patsubst %/,%,$(dir $(wildcard rtl/*/*.sv)))))

TB_TESTS := top_acquire top_sj pi_wrap pi_wrap_ramp single_level los_relock sigdet_flap \
	reset_lane reset_apb commit_back2back commit_inflight commit_detect \
	commit_precode commit_ffe_main mode_switch ts_relock ui_pause

# Tests of the detector, the adaptation and the monitor
TB_TESTS_MLSE := detect_short mlse_fullscale detect_switch
TB_TESTS_ADAPT := adapt_converge commit_tables
TB_TESTS_MON := mon_prbs_los mon_hist_snr mon_bringup eye_lock_mask eye_pcs
TB_TESTS_LONG := long_bringup
TB_TESTS += $(TB_TESTS_MLSE) $(TB_TESTS_ADAPT) $(TB_TESTS_MON) $(TB_TESTS_LONG)
TB_TESTS_REVIEW := hist_after_reset eye_long_dwell
TB_TESTS += $(TB_TESTS_REVIEW) soak
TB_TESTS_PHASE := phase_step
TB_TESTS += $(TB_TESTS_PHASE)
TB_TESTS_RELOCK := relock_reload
TB_TESTS += $(TB_TESTS_RELOCK)
TB_TESTS_FREQ := freq_step
TB_TESTS += $(TB_TESTS_FREQ)
TB_TESTS_ZONE := false_zone commit_detect_all
TB_TESTS += $(TB_TESTS_ZONE)
TB_TESTS_LOCK := wrong_lock lock_margin_noise lock_margin_low_snr
TB_TESTS += $(TB_TESTS_LOCK)
TB_TESTS_TIADC := tiadc_offset
TB_TESTS += $(TB_TESTS_TIADC)
# Climb bounds from lane release and the long ramp, run in CI only as
# variants of dv/run_tests.sh with the knobs of their cases
TB_TESTS_LOOP := timeout_climb ramp_hold
# Offset trims after a long run with ADC_OFFSET, run in CI only as variants
TB_TESTS_TRIM := tiadc_trims
# Relock after a loss of lock forced through the lock registers, run in CI
# only as variants
TB_TESTS_LOL := lol_relock

# Sizes in CI. Tests that measure a target run at 144 symbols, where the
# targets are defined. Every other test checks behaviour that does not depend
# on the block size and runs at 16 symbols. top_acquire, ts_relock, pi_wrap
# and pi_wrap_ramp run at both. The loop is slowest in UI at 144 symbols, so
# the frequency step of pi_wrap slips there (its known failure) and the wrap
# under the fastest ramp of the operating conditions is checked there too.
# long_bringup runs at both, because the climb must lock at either size.
# freq_step runs at 16 symbols at its defaults, and at 144, where its step
# is hardest, on the clean channel as variants of dv/run_tests.sh.
TB_TESTS_FULL := top_acquire top_sj ts_relock pi_wrap pi_wrap_ramp \
	$(filter detect_short detect_ber,$(TB_TESTS_MLSE)) $(TB_TESTS_LONG) eye_pcs
TB_TESTS_REDUCED := top_acquire ts_relock pi_wrap pi_wrap_ramp $(TB_TESTS_LONG) eye_pcs \
	$(filter-out $(TB_TESTS_FULL),$(TB_TESTS))

# Test knobs passed through as plusargs when set on the command line
TB_KNOBS := MODE PPM SEED SJ_UIPP SJ_MHZ RJ_UI SNR FROM TO RELOCKS CHANNEL DETECT \
	MAIN MAIN2 PRECODE GRAY PRBS DATA_CYCLES WATCHDOG CDR_KP CDR_KI FAST_TIMERS \
	TS_MODES SEQ_WATCHDOG PI_SIGN VERBOSE ADAPT_CTRL MISMATCH SKEW_UI RAMP_US SOAK_OPS STEP_UI \
	STEP_PPM START_UI MAIN_TAP PRE1 FFE_TAPS CLIMBS RAMP_PPM ADC_SNR NOISE_SNR SOAK_DROP SOAK_TRACE \
	FORCE_TIMEOUT KEEP_WATCHDOG SJ_BOUND SJ_ERRORS ADC_OFFSET TRELLIS_53G
TB_PLUSARGS := $(foreach knob,$(TB_KNOBS),$(if $($(knob)),+$(knob)=$($(knob))))
TB_RUN := $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1)

.PHONY: tb-build tb-tests tb-tests-full tb-tests-reduced tb-acquire-seeds tb-sj-seeds tb-sj-range tb-nrz-acquire tb-nrz-filed tb-nrz-climb-range \
	tb-long-seeds tb-reach-matrix reach tb-freq-step tb-ppm-sweep tb-sweep tb-sweep-list $(TB_TESTS) \
	$(TB_TESTS_LOOP) $(TB_TESTS_TRIM) $(TB_TESTS_LOL)

tb-build: $(TB_BIN)

# Each test runs in a process of its own (hrx_tb_tests.svh), so that no
# generated function is too large for gcc. The 16-symbol build, where the
# long runs are, is compiled at -O1. The full build stays at -O0, because
# at -O1 its C++ took about 540 s more CPU and its five CI runs saved 235 s.
# The slow path (constructors and the first evaluation) is always at -O0.
TB_OPT_full := -O0
TB_OPT_reduced := -O1
TB_OPT ?= $(TB_OPT_$(BUILD_SIZE))
TB_MODEL_OBJECTS := $(notdir $(TB_CPP:.cpp=.o))

$(TB_BIN): $(TB_SOURCES) $(RTL_FILES) $(CHECKER_FILES) rtl/hrx_$(BUILD_SIZE).f
	@mkdir -p $(TB_DIR)
	$(VERILATOR) --cc --exe --main --timing --assert -j $(TB_JOBS) -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -Irtl/common -Idv/tb $(TB_LIBRARY) $(TB_COVERAGE_FLAGS) \
		-f rtl/hrx_$(BUILD_SIZE).f $(CHECKER_FILES) dv/tb/hrx_tb.sv $(abspath $(TB_CPP)) \
		--top-module hrx_tb --Mdir $(TB_DIR) -o Vhrx_tb \
		--output-split 20000 --output-groups 0 -CFLAGS "-I$(abspath dv/tb)" > $(TB_DIR)/build.log 2>&1 \
		|| (tail -40 $(TB_DIR)/build.log; exit 1)
	@cd $(TB_DIR) && $(MAKE) -f Vhrx_tb.mk -j $(TB_JOBS) OPT_FAST=$(TB_OPT) OPT_GLOBAL=-O1 OPT_SLOW=-O0 \
		--eval "$(TB_MODEL_OBJECTS): private override OPT_FAST = -O1" \
		default >> build.log 2>&1 || (tail -40 build.log; exit 1)

$(TB_TESTS) $(TB_TESTS_LOOP) $(TB_TESTS_TRIM) $(TB_TESTS_LOL): $(TB_BIN)
	$(TB_RUN) +TEST=$@ $(TB_PLUSARGS)

# The test names, and the CI lists of dv/run_tests.sh
tb-tests:
	@echo $(TB_TESTS) $(TB_TESTS_LOOP) $(TB_TESTS_TRIM) $(TB_TESTS_LOL)

tb-tests-full:
	@echo $(TB_TESTS_FULL)

tb-tests-reduced:
	@echo $(TB_TESTS_REDUCED)

# Acquisition target over many seeds: every seed must lock within the
# target, and the slowest lock is printed
SEEDS ?= 20
tb-acquire-seeds: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@status=0; worst=0; \
	for seed in `seq 1 $(SEEDS)`; do \
		for ppm in 200 -200; do \
			log=$(TB_DIR)/logs/acquire_$${seed}_$${ppm}.log; \
			$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +TEST=top_acquire \
				+SEED=$$seed +PPM=$$ppm +MODE=pam4_53g +CHANNEL=mid > $$log 2>&1 || status=1; \
			lock=`sed -n 's/.*RESULT lock_ui=\([0-9]*\).*/\1/p' $$log`; \
			echo "seed $$seed ppm $$ppm: lock $${lock:-none} UI, `tail -1 $$log`"; \
			if [ -z "$$lock" ]; then status=1; elif [ $$lock -gt $$worst ]; then worst=$$lock; fi; \
		done; \
	done; \
	echo "slowest lock $$worst UI, target 400000 UI"; exit $$status

# Tracking target over seeds: top_sj in pam4_53g on the mid channel with
# 0.2 UIpp at 2 MHz, the peak sampling-phase error of every seed and the worst
tb-sj-seeds: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@status=0; worst=0; \
	for seed in `seq 1 $(SEEDS)`; do \
		log=$(TB_DIR)/logs/sj_$${seed}.log; \
		$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +TEST=top_sj +SEED=$$seed \
			+MODE=pam4_53g +CHANNEL=mid +SJ_UIPP=0.2 +SJ_MHZ=2 > $$log 2>&1 || status=1; \
		peak=`sed -n 's/.*RESULT phase_peak_ui=\([0-9.]*\).*/\1/p' $$log`; \
		echo "seed $$seed: peak $${peak:-none} UI, `tail -1 $$log`"; \
		if [ -z "$$peak" ]; then status=1; \
		else worst=`echo $$peak $$worst | awk '{ print ($$1 > $$2) ? $$1 : $$2 }'`; fi; \
	done; \
	echo "worst peak sampling-phase error $$worst UI, target 0.06 UI"; \
	awk -v worst=$$worst 'BEGIN { exit !(worst <= 0.06) }' || status=1; \
	exit $$status
# Tracking target across the lane's SNR range: top_sj in pam4_53g at +200
# and -200 ppm with 0.2 UIpp at 2 MHz, seeds 1 to SEEDS, at each point of
# SJ_POINTS (channel, SNR plusarg, main tap written alone or - for the taps
# file). The SNR plusarg leaves out the ADC's quantization, so the points
# are 42.0 (no noise), 39.6, 32.0, 29.5 and 25.0 dB at the ADC. Runs go
# TB_JOBS at a time.
SJ_POINTS ?= clean:200:- clean:43.28:- clean:32.45:- mid:30:- mid:25.16:193
tb-sj-range: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@for point in $(SJ_POINTS); do for ppm in 200 -200; do for seed in `seq 1 $(SEEDS)`; do \
		echo "$$point $$ppm $$seed"; done; done; done | tr ':' ' ' | \
	xargs -P $(TB_JOBS) -L 1 sh -c 'tap=""; [ "$$2" = "-" ] || tap="+MAIN_TAP=$$2"; \
		$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$$4 +TEST=top_sj +MODE=pam4_53g \
		+CHANNEL=$$0 +SNR=$$1 $$tap +PPM=$$3 +SEED=$$4 +SJ_UIPP=0.2 +SJ_MHZ=2 \
		> $(TB_DIR)/logs/sj_range_$$0_$$1_$$3_$$4.log 2>&1; true'
	@status=0; worst=0; \
	for point in $(SJ_POINTS); do for ppm in 200 -200; do for seed in `seq 1 $(SEEDS)`; do \
		set -- `echo $$point | tr ':' ' '`; \
		log=$(TB_DIR)/logs/sj_range_$$1_$$2_$${ppm}_$$seed.log; \
		peak=`sed -n 's/.*RESULT phase_peak_ui=\([0-9.]*\).*/\1/p' $$log`; \
		echo "$$1 SNR $$2 main tap $$3 ppm $$ppm seed $$seed: peak $${peak:-none} UI, `tail -1 $$log`"; \
		if [ -z "$$peak" ]; then status=1; \
		else worst=`echo $$peak $$worst | awk '{ print ($$1 > $$2) ? $$1 : $$2 }'`; fi; \
	done; done; done; \
	echo "worst peak sampling-phase error $$worst UI, target 0.06 UI"; \
	awk -v worst=$$worst 'BEGIN { exit !(worst <= 0.06) }' || status=1; \
	exit $$status
# NRZ acquisition: short and mid channel, +/-100 and +/-200 ppm, seeds 1 to 3.
# Every run must lock on its first climb and within the bound, and each
# lock time is printed. Runs go TB_JOBS at a time. NRZ_CHANNELS, NRZ_PPMS
# and NRZ_KNOBS (extra plusargs) pick another case, and NRZ_TAG keeps its
# logs apart.
NRZ_SEEDS ?= 1 2 3
NRZ_CHANNELS ?= short mid
NRZ_PPMS ?= 100 -100 200 -200
NRZ_KNOBS ?=
NRZ_TAG ?= nrz_acquire
tb-nrz-acquire: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@for channel in $(NRZ_CHANNELS); do for ppm in $(NRZ_PPMS); do for seed in $(NRZ_SEEDS); do \
		echo "$$channel $$ppm $$seed"; done; done; done | \
	xargs -P $(TB_JOBS) -L 1 sh -c '$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$$2 \
		+TEST=nrz_acquire +MODE=nrz_26g +CHANNEL=$$0 +PPM=$$1 +SEED=$$2 $(NRZ_KNOBS) \
		> $(TB_DIR)/logs/$(NRZ_TAG)_$$0_$$1_$$2.log 2>&1; true'
	@status=0; worst=0; \
	for channel in $(NRZ_CHANNELS); do for ppm in $(NRZ_PPMS); do for seed in $(NRZ_SEEDS); do \
		log=$(TB_DIR)/logs/$(NRZ_TAG)_$${channel}_$${ppm}_$${seed}.log; \
		lock=`sed -n 's/.*RESULT lock_ui=\(-*[0-9]*\) climbs=\([0-9]*\) bound_ui=\([0-9]*\).*/\1 \2 \3/p' $$log`; \
		set -- $$lock; last=`tail -1 $$log`; \
		if [ -z "$$lock" ]; then climb="no result"; status=1; \
		elif [ "$$2" = 1 ]; then climb="first climb"; else climb="climb $$2"; status=1; fi; \
		case "$$last" in *" passed, 0 failed") ;; *) status=1 ;; esac; \
		if [ -n "$$lock" ] && [ $$1 -gt $$worst ]; then worst=$$1; fi; \
		echo "$$channel $$ppm ppm seed $$seed: lock $${1:-none} UI, $$climb, bound $${3:-none} UI, $$last"; \
	done; done; done; \
	echo "slowest lock $$worst UI"; exit $$status
# The filed NRZ case: the short channel with every tap written as filed for
# it, 31 dB, at the four offsets on seeds 1 to 4. Its bound is 3,347 blocks
# at 144 symbols.
NRZ_FILED_SEEDS ?= 1 2 3 4
NRZ_FILED_KNOBS := +SNR=31 +MAIN_TAP=113 +PRE1=6 +FFE_TAPS=-2,-4,-2,-1,-1,-1,-1
tb-nrz-filed: $(TB_BIN)
	@$(MAKE) --no-print-directory tb-nrz-acquire NRZ_CHANNELS=short NRZ_SEEDS="$(NRZ_FILED_SEEDS)" \
		NRZ_KNOBS="$(NRZ_FILED_KNOBS)" NRZ_TAG=nrz_filed
# First NRZ climb of the filed case across the SNR range: timeout_climb in
# nrz_26g on the short channel with every tap written as filed and an ADC
# without slice mismatch, at each SNR plusarg of NRZ_CLIMB_SNRS (noise of
# 1.1, 0.95, 0.8, 0.6, 0.4, 0.22 and 0.12 LSB rms against the pulse file's
# 1,535.2 LSB^2, then none), the four offsets and seeds NRZ_CLIMB_SEEDS. A
# run fails when any check of timeout_climb fails, and the misses of the
# first climb are counted. Runs go TB_JOBS at a time.
NRZ_CLIMB_SNRS ?= 31.04 32.31 33.8 36.3 39.82 45 50 200
NRZ_CLIMB_PPMS ?= -200 -100 100 200
NRZ_CLIMB_SEEDS ?= 1 2
NRZ_CLIMB_KNOBS := +MODE=nrz_26g +CHANNEL=short +MISMATCH=0 +MAIN_TAP=113 +PRE1=6 \
	+FFE_TAPS=-2,-4,-2,-1,-1,-1,-1
tb-nrz-climb-range: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@for snr in $(NRZ_CLIMB_SNRS); do for ppm in $(NRZ_CLIMB_PPMS); do for seed in $(NRZ_CLIMB_SEEDS); do \
		echo "$$snr $$ppm $$seed"; done; done; done | \
	xargs -P $(TB_JOBS) -L 1 sh -c '$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$$2 \
		+TEST=timeout_climb $(NRZ_CLIMB_KNOBS) +SNR=$$0 +PPM=$$1 +SEED=$$2 \
		> $(TB_DIR)/logs/nrz_climb_$$0_$$1_$$2.log 2>&1; true'
	@status=0; misses=0; runs=0; \
	for snr in $(NRZ_CLIMB_SNRS); do for ppm in $(NRZ_CLIMB_PPMS); do for seed in $(NRZ_CLIMB_SEEDS); do \
		log=$(TB_DIR)/logs/nrz_climb_$${snr}_$${ppm}_$${seed}.log; \
		result=`sed -n 's/^RESULT timeout_climb climbs=\([0-9]*\) timeouts=\([0-9]*\) lock_blocks=\(-*[0-9]*\) .* first_bound_blocks=\([0-9]*\) .*/\1 \2 \3 \4/p' $$log`; \
		set -- $$result; last=`tail -1 $$log`; runs=$$((runs + 1)); \
		case "$$last" in *" passed, 0 failed") ;; *) status=1 ;; esac; \
		if grep -q '^FAIL timeout_climb_first' $$log || [ -z "$$result" ]; then misses=$$((misses + 1)); fi; \
		echo "SNR $$snr ppm $$ppm seed $$seed: $${1:-no} climbs, $${2:--} timeouts, lock $${3:-none} blocks, first bound $${4:--} blocks, $$last"; \
	done; done; done; \
	echo "$$misses of $$runs first climbs missed"; exit $$status
# Long channel from the bring-up writes alone, seeds 1 to LONG_SEEDS at the
# build's size: every seed must lock on its first climb with clean data
LONG_SEEDS ?= 3
tb-long-seeds: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@status=0; \
	for seed in `seq 1 $(LONG_SEEDS)`; do \
		log=$(TB_DIR)/logs/long_bringup_$${seed}$(if $(PPM),_$(PPM)).log; \
		$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +TEST=long_bringup \
			+SEED=$$seed $(filter-out +SEED=%,$(TB_PLUSARGS)) > $$log 2>&1 || status=1; \
		lock=`sed -n 's/.*RESULT long_lock_ui=\([0-9]*\).*/\1/p' $$log`; \
		echo "seed $$seed: lock $${lock:-none} UI, `tail -1 $$log`"; \
		if [ -z "$$lock" ]; then status=1; fi; \
	done; exit $$status

# Lock point on each reach: make reach MODE=<mode> CHANNEL=<channel> PPM=<ppm>
reach: $(TB_BIN)
	$(TB_RUN) +TEST=reach $(TB_PLUSARGS)

# Reach matrix: every mode on the short, mid and long channels at +200 and
# -200 ppm with one seed, TB_JOBS runs at a time and a table line per run.
# A run fails when it misses its first climb or the bound, loses a bit after
# lock or its mean sampling phase from lock on lies further from phi_A than
# the tolerance. The second data run's mean (late) and phi_L are reported
# beside it.
REACH_SEED ?= 1
REACH_MODES := pam4_53g pam4_26g nrz_26g
REACH_CHANNELS := short mid long
tb-reach-matrix: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@for mode in $(REACH_MODES); do for channel in $(REACH_CHANNELS); do for ppm in 200 -200; do \
		echo "$$mode $$channel $$ppm"; done; done; done | \
	xargs -P $(TB_JOBS) -L 1 sh -c '$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(REACH_SEED) \
		+TEST=reach +MODE=$$0 +CHANNEL=$$1 +PPM=$$2 +SEED=$(REACH_SEED) \
		> $(TB_DIR)/logs/reach_$$0_$$1_$$2.log 2>&1; true'
	@status=0; \
	printf '%-9s %-7s %5s %9s %6s %9s %8s %8s %8s %8s %9s  %s\n' mode channel ppm lock_ui climbs \
		bound_ui mean phi_A distance late phi_L result; \
	for mode in $(REACH_MODES); do for channel in $(REACH_CHANNELS); do for ppm in 200 -200; do \
		log=$(TB_DIR)/logs/reach_$${mode}_$${channel}_$${ppm}.log; \
		last=`tail -1 $$log`; \
		case "$$last" in *" passed, 0 failed") ;; *) status=1 ;; esac; \
		grep -q '^RESULT reach ' $$log || status=1; \
		failed=`sed -n 's/^FAIL \([a-z_]*\):.*/\1/p' $$log | tr '\n' ' ' | sed 's/ $$//'`; \
		sed -n 's/^RESULT reach //p' $$log | awk -v mode=$$mode -v channel=$$channel -v ppm=$$ppm \
			-v last="$$last" -v failed="$$failed" ' \
			{ for (i = 1; i <= NF; i++) { split($$i, pair, "="); field[pair[1]] = pair[2] } } \
			END { printf "%-9s %-7s %5s %9s %6s %9s %8s %8s %8s %8s %9s  %s%s\n", mode, channel, ppm, \
				field["lock_ui"] == "" ? "none" : field["lock_ui"], field["climbs"] == "" ? "-" : field["climbs"], \
				field["bound_ui"] == "" ? "-" : field["bound_ui"], field["settled_ui"] == "" ? "-" : field["settled_ui"], \
				field["phi_a_ui"] == "" ? "-" : field["phi_a_ui"], field["distance_ui"] == "" ? "-" : field["distance_ui"], \
				field["late_ui"] == "" ? "-" : field["late_ui"], field["phi_l_ui"] == "" ? "-" : field["phi_l_ui"], \
				last, failed == "" ? "" : " (" failed ")" }'; \
	done; done; done; \
	exit $$status

# Detection target: dfe1 and mlse on the long channel, at least 2 million
# symbols per SNR point, the SNR at BER 1e-4 of each and their difference
tb-detect-ber: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@log=$(TB_DIR)/logs/detect_ber_seed$(or $(SEED),1).log; echo "detect_ber running, log in $$log"; \
	$(TB_RUN) +TEST=detect_ber +WATCHDOG=$(or $(WATCHDOG),20000000) \
		$(filter-out +WATCHDOG=%,$(TB_PLUSARGS)) \
		$(if $(BER_START_DFE1),+BER_START_DFE1=$(BER_START_DFE1)) \
		$(if $(BER_START_MLSE),+BER_START_MLSE=$(BER_START_MLSE)) > $$log 2>&1; \
	status=$$?; grep -E '^(RESULT|PASS|FAIL)' $$log; tail -1 $$log; exit $$status

# Frequency steps on a locked lane in pam4_53g on the mid channel, one line
# per step. Each starts at -STEP_PPM / 2 unless PPM is given. Steps of at
# most 40 ppm must be clean, larger ones must stay within the bounds for a
# slipping lane. Runs go TB_JOBS at a time.
FREQ_STEPS ?= 20 30 40 -40 50 60 100 200
tb-freq-step: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@for step in $(FREQ_STEPS); do echo $$step; done | \
	xargs -P $(TB_JOBS) -L 1 sh -c '$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1) \
		+TEST=freq_step +MODE=pam4_53g +CHANNEL=mid +STEP_PPM=$$0 \
		$(filter-out +TEST=% +MODE=% +CHANNEL=% +STEP_PPM=%,$(TB_PLUSARGS)) \
		> $(TB_DIR)/logs/freq_step_$$0.log 2>&1; true'
	@status=0; \
	for step in $(FREQ_STEPS); do \
		log=$(TB_DIR)/logs/freq_step_$$step.log; \
		last=`tail -1 $$log`; \
		case "$$last" in *" passed, 0 failed") ;; *) status=1 ;; esac; \
		grep -q '^RESULT freq_step ' $$log || status=1; \
		failed=`sed -n 's/^FAIL \([a-z_]*\):.*/\1/p' $$log | tr '\n' ' ' | sed 's/ $$//'`; \
		result=`sed -n 's/^RESULT freq_step //p' $$log`; \
		echo "$$result" | awk -v step=$$step -v last="$$last" -v failed="$$failed" ' \
			{ for (i = 1; i <= NF; i++) { split($$i, pair, "="); field[pair[1]] = pair[2] } } \
			END { if (field["outcome"] == "") { printf "step %s ppm: no result, %s\n", step, last; exit } \
				printf "step %+d ppm, %+.1f to %+.1f ppm, %s: %s, %s slipped symbols, %s blocks of slipped data, %s bit errors in %s, peak %s UI, settled after %s UI, fall %s UI after the slip, relock %s UI, after it %s bit errors, %s%s\n", \
				step, field["from_ppm"], field["to_ppm"], field["in_conditions"] == 1 ? "within" : "outside", \
				field["outcome"], field["slips"], field["slipped_blocks"], field["errors"], field["bits"], \
				field["peak_ui"], field["settle_ui"], field["slip_to_fall_ui"], field["relock_ui"], \
				field["after_errors"], last, failed == "" ? "" : " (" failed ")" }'; \
	done; \
	exit $$status

# CDR_PPM against the interface's accuracy: top_acquire in every mode at
# each offset of PPM_LIST, PPM_SEEDS seeds each from PPM_SEED on, alternating
# the short and mid channels, and at each offset of PPM_SJ_LIST with 0.2 UIpp
# at 2 MHz. Each run reads CDR_PPM once the lane has been locked for longer
# than two readout windows. Runs go TB_JOBS at a time.
PPM_LIST ?= -200 -100 -20 -5 0 5 20 100 200
PPM_SJ_LIST ?= -200 0 200
PPM_SEEDS ?= 4
PPM_SEED ?= 200000
PPM_DATA_CYCLES_full := 2600
PPM_DATA_CYCLES_reduced := 17300
tb-ppm-sweep: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs
	@index=0; for mode in pam4_53g pam4_26g nrz_26g; do \
		for ppm in $(PPM_LIST) $(addprefix sj,$(PPM_SJ_LIST)); do \
			for n in `seq 1 $(PPM_SEEDS)`; do \
				channel=short; [ $$((index % 2)) = 1 ] && channel=mid; \
				echo "$$mode $$ppm $$channel $$(($(PPM_SEED) + index))"; index=$$((index + 1)); \
			done; done; done > $(TB_DIR)/logs/ppm_sweep.list
	@xargs -P $(TB_JOBS) -L 1 sh -c 'jitter=""; ppm=$$1; case $$1 in sj*) ppm=$${1#sj}; \
		jitter="+SJ_UIPP=0.2 +SJ_MHZ=2";; esac; \
		$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$$3 +TEST=top_acquire +MODE=$$0 \
		+PPM=$$ppm +CHANNEL=$$2 +SEED=$$3 +DATA_CYCLES=$(PPM_DATA_CYCLES_$(BUILD_SIZE)) $$jitter \
		> $(TB_DIR)/logs/ppm_$$0_$$1_$$3.log 2>&1; true' < $(TB_DIR)/logs/ppm_sweep.list
	@while read mode ppm channel seed; do \
		log=$(TB_DIR)/logs/ppm_$${mode}_$${ppm}_$${seed}.log; \
		value=`sed -n 's/^[A-Z]* acquire_ppm_readout: CDR_PPM \(-*[0-9]*\) .*/\1/p' $$log`; \
		echo "$$mode $$ppm $$channel $$seed $${value:-none} `tail -1 $$log`"; \
	done < $(TB_DIR)/logs/ppm_sweep.list | awk ' \
		{ jitter = ($$2 ~ /^sj/); ppm = jitter ? substr($$2, 3) + 0 : $$2 + 0; limit = jitter ? 3.0 : 1.0; \
		  runs++; if ($$5 == "none") { none++; printf "%s %s ppm %s seed %s: no readout, %s\n", $$1, $$2, $$3, $$4, substr($$0, index($$0, $$6)); next } \
		  error = $$5 / 16.0 + ppm; size = error < 0 ? -error : error; \
		  key = $$1 " " $$2; if (!(key in worst) || size > worst[key]) { worst[key] = size; at[key] = $$4 } \
		  if (size > limit) { over++; printf "%s %s ppm %s seed %s: CDR_PPM %s, error %+.4f ppm over %.1f ppm\n", $$1, $$2, $$3, $$4, $$5, error, limit } \
		  if (size > (jitter ? top_sj : top)) { if (jitter) top_sj = size; else top = size } } \
		END { for (key in worst) printf "%s ppm: worst error %.4f ppm (seed %s)\n", key, worst[key], at[key] | "sort -k1,1 -k2,2n"; close("sort -k1,1 -k2,2n"); \
		  printf "%d runs, %d without a readout, %d over the limit, worst %.4f ppm static (limit 1), %.4f ppm with jitter (limit 3)\n", runs, none, over, top, top_sj; \
		  exit (none + over > 0) }'

# Seed sweep: SWEEP_RUNS runs from seed SWEEP_FIRST, SWEEP_JOBS at a time,
# each seed drawing its test and knobs inside the operating conditions
# (dv/sweep.sh). A line per failing run with its make command, a tally by
# test and class, and a failure if any run fails. tb-sweep-list prints the
# commands alone.
SWEEP_FIRST ?= 1000000
SWEEP_RUNS ?= 21
SWEEP_JOBS ?= 2
tb-sweep: $(TB_BIN)
	@bash dv/sweep.sh $(TB_BIN) $(BUILD_SIZE) $(SWEEP_FIRST) $(SWEEP_RUNS) $(SWEEP_JOBS) $(BUILD)

tb-sweep-list:
	@bash dv/sweep.sh $(TB_BIN) $(BUILD_SIZE) $(SWEEP_FIRST) $(SWEEP_RUNS) $(SWEEP_JOBS) $(BUILD) 1
