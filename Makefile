# Hamina-RX: lint, test, elaboration, formal and model targets

BUILD ?= build
BUILD_SIZE ?= full
TEST ?= all
PROP ?= all
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= 2
SIZES := full reduced

RTL_FILES := $(shell cat rtl/hrx_files.f)
CHECKER_FILES := $(sort $(wildcard rtl/*/hrx_*_checker.sv))
FORMAL_PROPS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

# Compiler cache for every Verilator build, kept in the build folder. The
# unit, mutant and testbench builds share the runtime objects through it, and
# the mutants of one unit share every file their faults do not touch.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Irtl/common \
	--x-assign unique --x-initial unique -CFLAGS -O1

.PHONY: all lint lint-header test elab formal mutants model vectors model-acquire model-track model-track-slow model-step model-readout coverage clean FORCE

all: lint test elab

# Lint: Verilator -Wall and slang on each shipped build, and on the small
# build of the gate-level check
lint: $(addprefix lint-,$(SIZES) small) lint-header

lint-header:
	gcc -fsyntax-only -std=c11 -Wall -Wextra -pedantic -Werror -Isw dv/unit/csr/hrx_regs_check.c

lint-%:
	@mkdir -p $(BUILD)
	$(VERILATOR) --lint-only -Wall rtl/hrx_lint.vlt -f rtl/hrx_$*.f --top-module hrx_top
	slang -q -f rtl/hrx_$*.f --top hrx_top

# Elaboration: Yosys reads the whole design and checks its structure
elab: $(addprefix elab-,$(SIZES))

elab-%:
	@mkdir -p $(BUILD)
	HRX_SIZE=$* yosys -q -l $(BUILD)/elab_$*.log -c syn/elab.tcl || (tail -30 $(BUILD)/elab_$*.log; exit 1)

# Formal: make formal PROP=<name> runs dv/formal/<name>.sby
ifeq ($(PROP),all)
formal: $(addprefix formal-,$(FORMAL_PROPS))
else
formal: formal-$(PROP)
endif

formal-%:
	@mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/$* dv/formal/$*.sby

# Unit tests: dv/unit/<unit>/hrx_<unit>_tb.sv at both sizes
unit_%: FORCE
	bash dv/run_unit.sh $* $(BUILD)

ifeq ($(TEST),all)
test:
	bash dv/run_tests.sh $(BUILD)
else
ifeq ($(COVERAGE),1)
$(error COVERAGE=1 builds and runs the whole CI list in $(BUILD)/coverage, so leave TEST unset)
endif
test: $(TEST)
endif

# Mutants: every row of dv/mutants/table.tsv applied to a copy of the RTL
# The equivalence proofs run beside the mutants, and their log is printed after them.
# The mutants are built instrumented like the unit tests of make test COVERAGE=1,
# so that after it the compiler cache holds every object a fault leaves unchanged.
mutants:
	@mkdir -p $(BUILD)
	@$(PYTHON) dv/mutants/equiv/run_equiv.py --build $(BUILD) > $(BUILD)/equiv.log 2>&1 & equiv=$$!; \
	COVERAGE=1 $(PYTHON) dv/mutants/hrx_mutants.py run --build $(BUILD) --jobs $(JOBS); status=$$?; \
	wait $$equiv || status=1; cat $(BUILD)/equiv.log; exit $$status

# Coverage: make test COVERAGE=1 builds and runs the CI tests instrumented in
# $(BUILD)/coverage, and make coverage merges their data, reports it and checks it
COVERAGE ?= 0
export COVERAGE
TB_COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage/hrx_coverage.vlt)

coverage:
	$(PYTHON) dv/coverage/hrx_coverage.py --build $(BUILD)/coverage

model:
	$(PYTHON) dv/model/hrx_model.py --out dv/tests/cases $(if $(CH),--channel $(CH)) $(if $(SNR),--snr $(SNR))

# The committed unit vectors must be what the model writes now
MODEL_UNITS := ffe mlse cdr out tiadc lvl seq adapt mon
vectors: $(addprefix vectors-,$(MODEL_UNITS))
vectors-%: FORCE
	@rm -rf $(BUILD)/vectors/$* && mkdir -p $(BUILD)/vectors/$*
	@$(PYTHON) dv/model/hrx_model.py --out $(BUILD)/vectors/$* --unit $* >/dev/null
	@cd $(BUILD)/vectors/$* && files=$$(find . -type f | sort) && [ -n "$$files" ] || \
		{ echo "vectors-$*: the model wrote no file"; exit 1; }; \
		for file in $$files; do cmp -s "$$file" "$(CURDIR)/dv/tests/cases/$$file" || \
		{ echo "vectors-$*: dv/tests/cases/$${file#./} differs from the model"; exit 1; }; done; \
		echo "vectors-$*: $$(echo "$$files" | wc -l) files as the model writes them"

# NRZ acquisition in the loop model at 144 and 16 symbols
model-acquire:
	$(PYTHON) dv/model/loop.py

# Tracking peak across the SNR range at both sizes, with the plain and the bounded error
model-track:
	$(PYTHON) dv/model/loop.py track

# Tracking peak of the 26.5625 GBd modes at 144 symbols, plain and with the lead
model-track-slow:
	$(PYTHON) dv/model/loop.py track-slow

# Frequency steps in the tracking gear, with the step assists tried for them
model-step:
	$(PYTHON) dv/model/step.py

# CDR_PPM readout error of window means and single blocks, and a lock-point move
model-readout:
	$(PYTHON) dv/model/readout.py

-include dv/tb/tb.mk

clean:
	rm -rf $(BUILD)

FORCE:

# Synthesis: make synth [UNIT="<name> ..."] maps each unit for ASAP7 and times it
.PHONY: synth synth-lane
synth:
	bash syn/synth.sh $(BUILD) $(UNIT)

# The lane's figure from the unit results already in $(BUILD)/synth
synth-lane:
	SYNTH_LANE_ONLY=1 bash syn/synth.sh $(BUILD)

# Layout: make pnr [UNIT=<name>] runs the OpenROAD flow on one unit
.PHONY: pnr
pnr:
	bash syn/pnr.sh $(BUILD) $(or $(UNIT),ffe_slice)

# Gate level: make gate [GATE_SIZE=small|reduced] synthesizes the top and runs the reset and closed-loop checks on it
.PHONY: gate
gate:
	bash syn/gate.sh $(BUILD)
