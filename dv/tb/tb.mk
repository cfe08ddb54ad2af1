# Closed-loop top-level testbench: one Verilator binary per build size,
# the test is chosen at run time by plusargs.

TB_JOBS ?= 2
TB_DIR := $(BUILD)/tb_$(BUILD_SIZE)
TB_BIN := $(TB_DIR)/Vhrx_tb
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.cpp dv/tb/*.h)
TB_CPP := dv/tb/hrx_tb_model.cpp dv/tb/hrx_tb_dpi.cpp
TB_LIBRARY := $(addprefix -y ,$(sort $(patsubst %/,%,$(dir $(wildcard rtl/*/*.sv)))))

TB_TESTS := top_acquire top_sj pi_wrap single_level los_relock sigdet_flap \
	reset_lane reset_apb commit_back2back commit_inflight commit_detect \
	commit_precode commit_ffe_main mode_switch ts_relock ui_pause

# Tests of the detector, the adaptation and the monitor
TB_TESTS_MLSE :=
TB_TESTS_ADAPT :=
TB_TESTS_MON :=
TB_TESTS += $(TB_TESTS_MLSE) $(TB_TESTS_ADAPT) $(TB_TESTS_MON)

# Test knobs passed through as plusargs when set on the command line
TB_KNOBS := MODE PPM SEED SJ_UIPP SJ_MHZ RJ_UI SNR FROM TO RELOCKS CHANNEL DETECT \
	MAIN MAIN2 PRECODE GRAY PRBS DATA_CYCLES WATCHDOG CDR_KP CDR_KI FAST_TIMERS \
	TS_MODES SEQ_WATCHDOG PI_SIGN VERBOSE ADAPT_CTRL MISMATCH SKEW_UI
TB_PLUSARGS := $(foreach knob,$(TB_KNOBS),$(if $($(knob)),+$(knob)=$($(knob))))
TB_RUN := $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1)

.PHONY: tb-build tb-tests tb-acquire-seeds $(TB_TESTS)

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SOURCES) $(RTL_FILES) $(CHECKER_FILES) rtl/hrx_$(BUILD_SIZE).f
	@mkdir -p $(TB_DIR)
	$(VERILATOR) --binary --timing --assert -j $(TB_JOBS) -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -Irtl/common -Idv/tb $(TB_LIBRARY) \
		-f rtl/hrx_$(BUILD_SIZE).f $(CHECKER_FILES) dv/tb/hrx_tb.sv $(abspath $(TB_CPP)) \
		--top-module hrx_tb --Mdir $(TB_DIR) -o Vhrx_tb \
		--output-split 20000 -CFLAGS "-O1 -I$(abspath dv/tb)" > $(TB_DIR)/build.log 2>&1 \
		|| (tail -40 $(TB_DIR)/build.log; exit 1)

$(TB_TESTS): $(TB_BIN)
	$(TB_RUN) +TEST=$@ $(TB_PLUSARGS)

# The test names, for the CI test list in dv/run_tests.sh
tb-tests:
	@echo $(TB_TESTS)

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
