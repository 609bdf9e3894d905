# Top-level Verilator harness, included from the top Makefile

SIM_VERILATOR ?= verilator
SIM_TB_SRCS := $(wildcard dv/tb/*.cpp)
SIM_MODEL_SRCS := dv/model/zvj_model.cpp dv/model/zvj_gen.cpp
SIM_CXX_DEPS := $(SIM_TB_SRCS) $(SIM_MODEL_SRCS) $(wildcard dv/tb/*.h) $(wildcard dv/model/*.h)
SIM_RTL_DEPS := rtl/zvj.f $(wildcard rtl/*.sv)
SIM_SMALL_GRID := ZVJ_N_ETA=16 ZVJ_N_PHI=24

# The sim build may carry warnings; lint runs separately with -Wall and no waiver.
SIM_VFLAGS := --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	-Wno-fatal --top-module zvj_top -f rtl/zvj.f
SIM_CFLAGS := -O2 -std=c++17 -I$(abspath dv/tb) -I$(abspath dv/model)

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
