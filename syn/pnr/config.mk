# OpenROAD flow configuration for one unit, picked by HRX_UNIT
export PLATFORM = asap7
export DESIGN_NAME = hrx_$(HRX_UNIT)
export DESIGN_NICKNAME = hrx_$(HRX_UNIT)
export VERILOG_FILES = $(addprefix $(HRX_ROOT)/,$(shell cat $(HRX_ROOT)/rtl/hrx_files.f))
export VERILOG_INCLUDE_DIRS = $(HRX_ROOT)/rtl/common
export SDC_FILE = $(HRX_ROOT)/syn/pnr/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# The top is laid out at 16 symbols per cycle, every other unit at full size
ifeq ($(HRX_UNIT),top)
export VERILOG_TOP_PARAMS = SYMBOLS 16 ADC_SLICES 16 MLSE_BLOCK 8
endif

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
