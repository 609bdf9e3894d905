# Top-level Verilator harness, included from the top Makefile

SIM_VERILATOR ?= verilator
SIM_TB_SRCS := $(filter-out dv/tb/regs_header_check.cpp,$(wildcard dv/tb/*.cpp))
SIM_MODEL_SRCS := dv/model/zvj_model.cpp dv/model/zvj_gen.cpp
SIM_CXX_DEPS := $(SIM_TB_SRCS) $(SIM_MODEL_SRCS) $(wildcard dv/tb/*.h) $(wildcard dv/model/*.h)
SIM_RTL_DEPS := rtl/zvj.f $(wildcard rtl/*.sv)
SIM_SMALL_GRID := ZVJ_N_ETA=16 ZVJ_N_PHI=24

# The sim build may carry warnings; lint runs separately with -Wall and no waiver.
SIM_VFLAGS := --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	-Wno-fatal --top-module zvj_top -f rtl/zvj.f
SIM_OPT ?= -O2
# Every model file compiles on its own. Verilator's default joins them into
# one unit per build job, and at 64 x 72 one such unit takes about 20
# minutes at -O2. Apart, a one-line change of a mutant also recompiles only
# the files it touches.
SIM_GROUPS ?= 64
SIM_VFLAGS += --output-groups $(SIM_GROUPS)
SIM_CFLAGS := $(SIM_OPT) -std=c++17 -I$(abspath dv/tb) -I$(abspath dv/model)

.PHONY: sim sim-test

sim: build/zvj_sim build/zvj_sim_small

build/zvj_sim: $(SIM_CXX_DEPS) $(SIM_RTL_DEPS)
	@mkdir -p build
	$(SIM_VERILATOR) $(SIM_VFLAGS) --Mdir build/obj_sim -CFLAGS "$(SIM_CFLAGS)" \
		-o $(abspath $@) $(abspath $(SIM_TB_SRCS) $(SIM_MODEL_SRCS))

build/zvj_sim_small: $(SIM_CXX_DEPS) $(SIM_RTL_DEPS)
	@mkdir -p build
	$(SIM_VERILATOR) $(SIM_VFLAGS) $(addprefix +define+,$(SIM_SMALL_GRID)) --Mdir build/obj_sim_small \
		-CFLAGS "$(SIM_CFLAGS) $(addprefix -D,$(SIM_SMALL_GRID))" \
		-o $(abspath $@) $(abspath $(SIM_TB_SRCS) $(SIM_MODEL_SRCS))

sim-test: sim
	dv/run_tests.sh

# REGISTER HEADER CHECK
# The C header is compared with the register table of the harness at both grids.
REGS_HEADER := sw/zvj_regs.h
REGS_CHECK_SRCS := dv/tb/regs_header_check.cpp dv/tb/zvj_regs.cpp dv/model/zvj_model.cpp
REGS_CHECK_DEPS := $(REGS_CHECK_SRCS) $(REGS_HEADER) dv/tb/zvj_tb.h dv/model/zvj_model.h
REGS_CHECK_CXXFLAGS := -std=c++17 -O2 -Wall -Werror -Idv/tb -Idv/model \
	-DZVJ_REGS_HEADER='"$(abspath $(REGS_HEADER))"'

.PHONY: regs-header-check

regs-header-check: build/regs_header_check build/regs_header_check_small
	build/regs_header_check
	build/regs_header_check_small

build/regs_header_check: $(REGS_CHECK_DEPS)
	@mkdir -p build
	$(CXX) $(REGS_CHECK_CXXFLAGS) -o $@ $(REGS_CHECK_SRCS)

build/regs_header_check_small: $(REGS_CHECK_DEPS)
	@mkdir -p build
	$(CXX) $(REGS_CHECK_CXXFLAGS) $(addprefix -D,$(SIM_SMALL_GRID)) -o $@ $(REGS_CHECK_SRCS)
