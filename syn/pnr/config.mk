# OpenROAD flow configuration for one unit, picked by HRX_UNIT
export PLATFORM = asap7
export DESIGN_NAME = hrx_$(HRX_UNIT)
export DESIGN_NICKNAME = hrx_$(HRX_UNIT)
# A macro's own RTL is left out, so its instances bind to the abstract's
# Liberty cell. Blackboxed from the RTL, each instance would carry the
# module's local parameters and genvars, which the cell does not have.
export VERILOG_FILES = $(addprefix $(HRX_ROOT)/,$(filter-out \
  $(foreach macro,$(HRX_MACROS),rtl/%/hrx_$(macro).sv),$(shell cat $(HRX_ROOT)/rtl/hrx_files.f)))
export VERILOG_INCLUDE_DIRS = $(HRX_ROOT)/rtl/common
export VERILOG_DEFINES = -D HRX_RAM_MACRO
export SDC_FILE = $(HRX_ROOT)/syn/pnr/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Unit size: the FFE and detector units at full width, the rest of the lane at
# 16 symbols. Only the parameters that the unit's top declares are passed.
HRX_TOP_FILE := $(firstword $(wildcard $(HRX_ROOT)/rtl/*/hrx_$(HRX_UNIT).sv))
ifneq ($(filter ffe_slice ffe mlse mlse_%,$(HRX_UNIT)),)
HRX_SIZE := full
else
HRX_SIZE := reduced
endif
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Z_]*\)=\([0-9]*\)$$/\1 \2/p' \
  $(HRX_ROOT)/rtl/hrx_$(HRX_SIZE).f | while read key value; do \
  grep -Eq "parameter +int +$$key\b" $(HRX_TOP_FILE) && echo "$$key $$value"; done)

# Port budgets: the large units and the parents of macros time their ports
# from their own clock tree, which stands for the parent's tree at the flops
# across the ports (constraint.sdc). With the ideal clock at its ports the
# window's tree reached its port-fed flops 723 to 1,045 ps late, and hold
# repair buried its inputs under 69,819 buffers.
ifneq ($(filter mlse_window mlse_engine mlse_dfe mlse ffe,$(HRX_UNIT)),)
export HRX_PORT_BUDGET = tree
endif

# Histogram RAMs as the platform's one-port macro
HRX_RAM_LIB = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(HRX_RAM_LIB)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Repeated sub-units are macros, each the abstract of its own layout in the
# same build folder (HRX_BUILD). Every trellis step of an engine is the
# abstract of the default step, the last written position, which keeps the
# most survivor bits.
HRX_MACROS_ffe = ffe_slice
HRX_MACROS_mlse_engine = mlse_step
HRX_MACROS_mlse_dfe = mlse_dfe_group
HRX_MACROS_mlse = mlse_engine mlse_window mlse_dfe
HRX_MACROS := $(HRX_MACROS_$(HRX_UNIT))

# The engine sets STEP and MLSE_BLOCK on every step, and the early DFE GROUP
# and HYPOTHESES on every group, which their abstracts have no use for, so
# slang is told to accept the overrides.
ifneq ($(filter mlse_engine mlse_dfe,$(HRX_UNIT)),)
export SYNTH_SLANG_ARGS = -Wno-undefined-param-override
endif
HRX_ABSTRACT = $(HRX_BUILD)/pnr/$(1)/results/asap7/hrx_$(1)/base/hrx_$(1)
$(foreach macro,$(HRX_MACROS),$(if $(wildcard $(call HRX_ABSTRACT,$(macro)).lef),,\
  $(error no abstract of $(macro) in $(HRX_BUILD), lay it out first)))
ADDITIONAL_LEFS += $(foreach macro,$(HRX_MACROS),$(call HRX_ABSTRACT,$(macro)).lef)
ADDITIONAL_LIBS += $(foreach macro,$(HRX_MACROS),$(call HRX_ABSTRACT,$(macro))_WC.lib)
export ADDITIONAL_GDS = $(foreach macro,$(HRX_MACROS),$(dir $(call HRX_ABSTRACT,$(macro)))6_final.gds)

# A unit that its parent takes as a macro, and that holds no macro itself,
# keeps its wires to M5 under a power ring, so that its parent routes over it
# on M6 and M7 and connects to its ring from M6.
ifneq ($(filter ffe_slice mlse_step mlse_dfe_group mlse_window,$(HRX_UNIT)),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# The step's metrics and survivors enter at its left edge and leave at the
# right at the same heights, with the clock at the middle of the bottom edge,
# so that the engine can chain its steps side by side with straight wires.
ifeq ($(HRX_UNIT),mlse_step)
export IO_CONSTRAINTS = $(HRX_ROOT)/syn/pnr/mlse_step_pins.tcl
endif

# The window's control delay line (window_ctrl) is a shift register of 64
# by 171 bits that Yosys collects into one memory before mapping it to
# flops, as make synth does, so the flow's memory check must allow it.
ifeq ($(HRX_UNIT),mlse_window)
export SYNTH_MEMORY_MAX_BITS = 16384
endif

# The engine and the early DFE route to M7 over their own macros, and their
# abstracts block every layer up to M7, so the detector crosses them on M8 and
# M9. They stay at M7, since at M9 nothing would be left above them. The flow
# takes layer RC from LAYER_PARASITICS_FILE, not from the platform's
# SET_RC_TCL, and the platform's own file has none for M8 and M9.
ifneq ($(filter mlse,$(HRX_UNIT)),)
export MAX_ROUTING_LAYER = M9
export LAYER_PARASITICS_FILE = $(HRX_ROOT)/syn/pnr/layer_rc.tcl
endif

# The parent's ring (M5 and M6) takes 1.7 um beside the core, more than the
# default margin of 1 um.
ifneq ($(HRX_MACROS),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export CORE_MARGIN = 2

# The resizer buffers long nets along their route, over the macros, where
# there are no rows. A buffer at the middle of a macro is about 30 um from
# the nearest row, beyond the default reach of detailed placement (500 sites
# and 100 rows, 27 um), so the reach is raised to 60 um each way.
export DETAIL_PLACEMENT_ARGS = -max_displacement {60 60}

# With the default halo of 2 um the macro placer tiles the whole core with
# macros 4 um apart, and those channels have no rows. A halo of 10 um leaves
# channels of 16 um of rows for the buffers of the nets between macros, and
# the parents' cores leave room for that halo.
export MACRO_PLACE_HALO = 10 10
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# The detector's level holds few but large macros: six engines of about
# 550 um square, the early DFE (290 um square) and the window, about 2.4 mm2
# in all, beside 11,318 um2 of its own cells. At 60 % the core is about
# 2.1 mm wide, enough for three engines side by side with their halos.
HRX_UTILIZATION_mlse = 60
endif

# Units with more ports than pin positions on the edge of a core at 50 %.
# The edge holds about 9.7 positions per um (two tracks apart on M4 and M5).
# The phase detector has 796 ports on 168 um2 of cells, with 780 positions
# at 50 %, and the register file 2,040 ports. The detector window has 12,853
# ports on 18,442 um2, which need a core of about 330 um square, and at 14 %
# it gets about 360 um.
HRX_UTILIZATION_pd = 20
HRX_UTILIZATION_csr = 25
HRX_UTILIZATION_mlse_window = 14

# The TI-ADC unit takes every slice's early-decision error for its offsets,
# and at 50 % its global route ended with 1,593 overflows on M2 to M7
HRX_UTILIZATION_tiadc = 40

# The early DFE's nine groups are placed by a script in a grid of three by
# three in symbol order, with their pins on the M4 and M5 tracks. The core
# holds that grid with 10 um channels for groups of up to 82 um (about 70 um
# expected from synthesis), and the script stops if the grid does not fit.
# The group abstract has no slew limit on its pins, so the library's limit is
# set for the repairs.
ifeq ($(HRX_UNIT),mlse_dfe)
export MACRO_PLACEMENT_TCL = $(HRX_ROOT)/syn/pnr/mlse_dfe_macros.tcl
export DIE_AREA = 0 0 290 290
export CORE_AREA = 2 2 288 288
HRX_REPAIR_TCL = $(HRX_ROOT)/syn/pnr/mlse_dfe_repair.tcl
export PRE_RESIZE_TCL = $(HRX_REPAIR_TCL)
endif

# The macro placer put the engine's trellis steps out of chain order, so the
# metric wires between them crossed the core. A script places them instead,
# in chain order in 7 rows of 7 with 20 um channels, and the core (546 um
# square) is sized for that grid with about 30 um around it. With the
# platform's average clock RC (M2 to M4) the tree reached a step 1,169 ps
# after the port, and every input of the engine needs about that much hold
# buffering, so the engine routes its clock on M6 and M7 and estimates the
# clock wires with their RC.
ifeq ($(HRX_UNIT),mlse_engine)
export MACRO_PLACEMENT_TCL = $(HRX_ROOT)/syn/pnr/mlse_engine_macros.tcl
export IO_CONSTRAINTS = $(HRX_ROOT)/syn/pnr/mlse_engine_pins.tcl
export DIE_AREA = 0 0 550 550
export CORE_AREA = 2 2 548 548
export MIN_CLK_ROUTING_LAYER = M6
export LAYER_PARASITICS_FILE = $(HRX_ROOT)/syn/pnr/clock_rc.tcl
endif

# The macro placer spread the FFE's 144 slices over a core of 1,157 um at
# 35 % in no useful order, with the tap logic in the upper right and the
# reset pin at a corner, so a tap bit crossed up to 1.6 mm and the reset up to
# 2.2 mm, each as a chain of 30 to 40 buffers. A script now places
# the slices in a grid of 12 by 12 (908 um with its channels), in symbol
# order, with the tap select and the reset root in a wider channel through the
# middle and their pins at the middle of the bottom and top edges. The tap
# word reaches the slices through one register copy per group of 12, which
# placement pulls among its slices. The nets that reach
# every slice get balanced buffer trees before global placement, which is not
# timing driven, since that mode removes them and buffers the same nets its
# own way (it also took 25 minutes and 8 GB). The resizer applies the
# library's slew limit to the slice pins, which the abstract leaves open.
ifeq ($(HRX_UNIT),ffe)
export MACRO_PLACEMENT_TCL = $(HRX_ROOT)/syn/pnr/ffe_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(HRX_ROOT)/syn/pnr/ffe_pins.tcl
export DIE_AREA = 0 0 916 916
export CORE_AREA = 2 2 914 914
export GPL_TIMING_DRIVEN = 0
export PRE_GLOBAL_PLACE_TCL = $(HRX_ROOT)/syn/pnr/ffe_trees.tcl
HRX_REPAIR_TCL = $(HRX_ROOT)/syn/pnr/ffe_repair.tcl
export PRE_RESIZE_TCL = $(HRX_REPAIR_TCL)
endif
ifeq ($(filter mlse_dfe mlse_engine ffe,$(HRX_UNIT)),)
export CORE_UTILIZATION = $(or $(HRX_UTILIZATION_$(HRX_UNIT)),50)
endif
export PLACE_DENSITY = 0.6
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(HRX_RAM_LIB) \
  $(foreach macro,$(HRX_MACROS),$(call HRX_ABSTRACT,$(macro))_BC.lib)
export ADDER_MAP_FILE :=

# Setup over-repair after the clock tree and global routing. The level unit
# routed 1.2 ps short at WC on its near-count path, because detailed routing
# adds delay that the repairs before it did not see.
HRX_SETUP_MARGIN_lvl = 30
export SETUP_SLACK_MARGIN = $(or $(HRX_SETUP_MARGIN_$(HRX_UNIT)),0)

# Hold repair without a buffer cap, and the summary that syn/pnr.sh reads
HRX_REPAIR_TCL ?= $(HRX_ROOT)/syn/pnr/repair.tcl
export PRE_CTS_TCL = $(HRX_REPAIR_TCL)
export PRE_GLOBAL_ROUTE_TCL = $(HRX_REPAIR_TCL)
export POST_FINAL_REPORT_TCL = $(HRX_ROOT)/syn/pnr/summary.tcl
