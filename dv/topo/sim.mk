# zvj_topo harness, included from the top Makefile

TOPO_VERILATOR ?= verilator
TOPO_RTL_LIST ?= rtl/zvj_topo.f
TOPO_TB_SRCS := dv/topo/topo_sim.cpp dv/topo/topo_bench.cpp dv/topo/topo_gen.cpp dv/topo/topo_regs.cpp \
	dv/topo/topo_scenarios.cpp
TOPO_MODEL_SRCS := dv/topo/topo_model.cpp dv/model/zvj_model.cpp dv/model/zvj_gen.cpp
TOPO_CXX_DEPS := $(TOPO_TB_SRCS) $(TOPO_MODEL_SRCS) $(wildcard dv/topo/*.h) $(wildcard dv/model/*.h)
TOPO_RTL_DEPS := $(TOPO_RTL_LIST) $(wildcard rtl/*.sv)

# The reduced build, as Verilator parameters and as defines of the harness
TOPO_SMALL := N_JETS=4 N_EGS=2 N_TAUS=2 N_ALGO=4 N_ETA=32

# The sim build may carry warnings; lint of the RTL runs apart.
TOPO_OPT ?= -O2
TOPO_GROUPS ?= 16
TOPO_VFLAGS := --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	-Wno-fatal --top-module zvj_topo -f $(TOPO_RTL_LIST) --output-groups $(TOPO_GROUPS)
TOPO_CFLAGS := $(TOPO_OPT) -std=c++17 -I$(abspath dv/topo) -I$(abspath dv/model)

.PHONY: topo-sim topo-test

topo-sim: build/zvj_topo_sim build/zvj_topo_sim_small

build/zvj_topo_sim: $(TOPO_CXX_DEPS) $(TOPO_RTL_DEPS)
	@mkdir -p build
	$(TOPO_VERILATOR) $(TOPO_VFLAGS) --Mdir build/obj_topo_sim -CFLAGS "$(TOPO_CFLAGS)" \
		-o $(abspath $@) $(abspath $(TOPO_TB_SRCS) $(TOPO_MODEL_SRCS))

build/zvj_topo_sim_small: $(TOPO_CXX_DEPS) $(TOPO_RTL_DEPS)
	@mkdir -p build
	$(TOPO_VERILATOR) $(TOPO_VFLAGS) $(addprefix -G,$(TOPO_SMALL)) --Mdir build/obj_topo_sim_small \
		-CFLAGS "$(TOPO_CFLAGS) $(addprefix -DTOPO_,$(TOPO_SMALL))" \
		-o $(abspath $@) $(abspath $(TOPO_TB_SRCS) $(TOPO_MODEL_SRCS))

topo-test: build/zvj_topo_sim build/zvj_topo_sim_small
	TEST_BINARIES="zvj_topo_sim zvj_topo_sim_small" bash dv/run_tests.sh
