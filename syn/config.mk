# DESIGN
# DESIGN_NAME picks the top of a run (zvj_top by default) and ZVJ_FILELIST
# its file list (rtl/zvj.f by default). ZVJ_GRID picks the grid of zvj (full
# 64 x 72, small 16 x 24) and ZVJ_PARAMS sets parameters of the top as NAME
# VALUE pairs. ZVJ_CUT names modules whose instances directly below the top
# are laid out by runs of their own (syn/cut.tcl).
export PLATFORM         = asap7
export DESIGN_NAME     ?= zvj_top
export DESIGN_NICKNAME  = zvj

ZVJ_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
ZVJ_FILELIST ?= rtl/zvj.f
ZVJ_RTL  := $(shell sed -e 's/\#.*//' $(ZVJ_ROOT)/$(ZVJ_FILELIST))
ZVJ_GRID ?= full

export VERILOG_FILES = $(addprefix $(ZVJ_ROOT)/,$(ZVJ_RTL))
export SDC_FILE      = $(ZVJ_ROOT)/syn/zvj.sdc

# FRONTEND
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES    = -D SYNTHESIS
ifeq ($(ZVJ_GRID),small)
  export VERILOG_DEFINES += -D ZVJ_N_ETA=16 -D ZVJ_N_PHI=24
endif
export VERILOG_TOP_PARAMS = $(ZVJ_PARAMS)
ZVJ_CUT ?=
ifneq ($(strip $(ZVJ_CUT)),)
  export ZVJ_CUT
  export SYNTH_CANONICALIZE_TCL = $(ZVJ_ROOT)/syn/cut.tcl
endif
export SYNTH_HIERARCHICAL = 1

# Modules above 1000 gate equivalents keep their boundary. The slang
# frontend names every instance module after its path, so sta.tcl charges
# cells to a unit by instance prefix (u_jet/ or u_jet.) and not by module.
export SYNTH_MINIMUM_KEEP_SIZE = 1000

# MEMORIES
export VERILOG_DEFINES += -D ZVJ_ASAP7_MACROS
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FAx1 is a weak cell with inverted outputs, so adders are left to the
# Kogge-Stone map and ABC.
export ADDER_MAP_FILE =

# SYNTH_ARGS=-noabc from the environment skips the generic ABC pass before
# mapping. On zvj_sums it gave the accumulator adders about 260 ps back, at
# 4 % more cells and 60 % more run time.
export SYNTH_ARGS ?=

# LAYOUT
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT   = 100
export PRE_CTS_TCL       = $(ZVJ_ROOT)/syn/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(ZVJ_ROOT)/syn/final_report.tcl

# Hold is repaired at both corners after clock tree synthesis and after
# global routing, never after detailed routing, so the margin must cover the
# move from global-route estimates to the extracted routes. zvj_readout ended
# at -6.7 ps at BC with a 10 ps margin, a move of about 17 ps at the
# write-data pins of its object ring macros.
export HOLD_SLACK_MARGIN = 25
