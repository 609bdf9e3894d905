# ZVJ_TOPO REFERENCE MODEL, self-check and pair unit testbench

BUILD ?= build
TOPO_DV := dv/topo
TOPO_CXX ?= g++
TOPO_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Wpedantic -Wshadow
TOPO_MODEL_SRC := $(TOPO_DV)/topo_model.cpp
TOPO_MODEL_DEPS := $(TOPO_MODEL_SRC) $(TOPO_DV)/topo_model.h
TOPO_SEED ?= 1
TOPO_PAIR_RANDOM ?= 1000000

TOPO_PAIR_RTL := rtl/zvj_topo_pkg.sv rtl/zvj_topo_tables.sv rtl/zvj_topo_pair.sv
TOPO_PAIR_OBJ := $(BUILD)/obj_topo_pair
TOPO_PAIR_VERILATOR := verilator --cc --exe --build -j 2 --assert -Wno-fatal \
  --x-assign unique --x-initial unique \
  -CFLAGS -O2 -CFLAGS -std=c++17 -CFLAGS -I$(CURDIR)/$(TOPO_DV) \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

.PHONY: topo-model-check topo-pair-tb

$(BUILD)/topo_model_check: $(TOPO_DV)/model_check.cpp $(TOPO_MODEL_DEPS)
	@mkdir -p $(BUILD)
	$(TOPO_CXX) $(TOPO_CXXFLAGS) -I$(TOPO_DV) -o $@ $(TOPO_MODEL_SRC) $(TOPO_DV)/model_check.cpp

topo-model-check: $(BUILD)/topo_model_check
	$(BUILD)/topo_model_check --seed $(TOPO_SEED)

$(BUILD)/topo_pair_tb: $(TOPO_DV)/pair_tb.cpp $(TOPO_MODEL_DEPS) $(TOPO_PAIR_RTL) $(TOPO_DV)/model.mk
	@mkdir -p $(TOPO_PAIR_OBJ)
	$(TOPO_PAIR_VERILATOR) --top-module zvj_topo_pair --Mdir $(TOPO_PAIR_OBJ) -o $(abspath $@) \
	  $(TOPO_PAIR_RTL) $(CURDIR)/$(TOPO_DV)/pair_tb.cpp $(CURDIR)/$(TOPO_MODEL_SRC) \
	  > $(TOPO_PAIR_OBJ)/build.log 2>&1 || { cat $(TOPO_PAIR_OBJ)/build.log; exit 1; }

topo-pair-tb: $(BUILD)/topo_pair_tb
	$(BUILD)/topo_pair_tb --seed $(TOPO_SEED) --random $(TOPO_PAIR_RANDOM)
