# SETTINGS
# CI measures at 16 x 24. COV_GRIDS="small full" adds the 64 x 72 top-level
# tests, outside CI, in a folder of its own (COV_DIR=build/coverage_full).
# cp_evq_two_events can only be hit at 16 x 24, so COV_GRIDS=full alone fails.
COV_DIR ?= build/coverage
COV_SRC := dv/coverage
COV_GRIDS ?= small
COV_TIMEOUT ?= 1200
COV_SMALL := ZVJ_N_ETA=16 ZVJ_N_PHI=24
COV_RTL := $(shell sed -e 's/\#.*//' rtl/zvj.f)
COV_DEPS := $(COV_RTL) rtl/zvj.f $(COV_SRC)/zvj_cover.sv $(COV_SRC)/zvj_cover_dump.cpp \
  $(COV_SRC)/coverage.mk

# Line coverage carries the if, else and case arms that the report counts as
# branches. Toggle coverage is not part of the figures and is not built.
COV_VERILATOR := verilator --cc --exe --build -j 2 --assert --output-groups 64 \
  --x-assign unique --x-initial unique -Wno-fatal \
  --coverage-line --coverage-user \
  -CFLAGS -O1 -CFLAGS -std=c++17 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

COV_SIM_SRCS = $(wildcard dv/tb/*.cpp) dv/model/zvj_model.cpp dv/model/zvj_gen.cpp
COV_SIM_DEPS = $(COV_SIM_SRCS) $(wildcard dv/tb/*.h) $(wildcard dv/model/*.h)
COV_UNIT_DEPS = $(wildcard dv/unit/*.h dv/unit/*.cpp) dv/model/zvj_model.cpp dv/model/zvj_model.h

# BINARIES

# cov_build: binary, top, defines, extra verilator arguments, C++ sources
define cov_build
	@mkdir -p $(COV_DIR)/obj/$(notdir $(1))
	$(COV_VERILATOR) --top-module $(2) --Mdir $(COV_DIR)/obj/$(notdir $(1)) -o $(abspath $(1)) \
	  $(addprefix +define+,$(3)) $(addprefix -CFLAGS -D,$(3)) $(4) \
	  -f rtl/zvj.f $(COV_SRC)/zvj_cover.sv \
	  $(abspath $(5) $(COV_SRC)/zvj_cover_dump.cpp) \
	  > $(COV_DIR)/obj/$(notdir $(1))/build.log 2>&1 \
	  || { tail -n 40 $(COV_DIR)/obj/$(notdir $(1))/build.log; exit 1; }
endef

COV_TB_FLAGS := -CFLAGS -I$(CURDIR)/dv/tb -CFLAGS -I$(CURDIR)/dv/model
COV_UNIT_FLAGS := -CFLAGS -I$(CURDIR)/dv/unit -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -DZVJ_HAVE_MODEL

COV_BINS := $(COV_DIR)/jet_tb_small $(COV_DIR)/sort_tb_small $(COV_DIR)/cordic_tb_small \
  $(COV_DIR)/readout_tb_small
ifneq ($(filter small,$(COV_GRIDS)),)
COV_BINS += $(COV_DIR)/zvj_sim_small
endif
ifneq ($(filter full,$(COV_GRIDS)),)
COV_BINS += $(COV_DIR)/zvj_sim
endif

.PHONY: coverage coverage-build

coverage-build: $(COV_BINS)

$(COV_DIR)/zvj_sim_small: $(COV_DEPS) $(COV_SIM_DEPS)
	$(call cov_build,$@,zvj_top,$(COV_SMALL),$(COV_TB_FLAGS),$(COV_SIM_SRCS))

$(COV_DIR)/zvj_sim: $(COV_DEPS) $(COV_SIM_DEPS)
	$(call cov_build,$@,zvj_top,,$(COV_TB_FLAGS),$(COV_SIM_SRCS))

$(COV_DIR)/jet_tb_small: $(COV_DEPS) $(COV_UNIT_DEPS)
	$(call cov_build,$@,zvj_jet,$(COV_SMALL),$(COV_UNIT_FLAGS),dv/unit/jet_tb.cpp dv/model/zvj_model.cpp)

$(COV_DIR)/sort_tb_small: $(COV_DEPS) $(COV_UNIT_DEPS)
	$(call cov_build,$@,zvj_sort,$(COV_SMALL),$(COV_UNIT_FLAGS),dv/unit/sort_tb.cpp dv/model/zvj_model.cpp)

# The CORDIC is built at the input width that zvj_sums gives it at 16 x 24.
$(COV_DIR)/cordic_tb_small: $(COV_DEPS) $(COV_UNIT_DEPS)
	$(call cov_build,$@,zvj_cordic,$(COV_SMALL) ZVJ_CORDIC_IN_W=39,$(COV_UNIT_FLAGS) -GIN_W=39,dv/unit/cordic_tb.cpp dv/model/zvj_model.cpp)

$(COV_DIR)/readout_tb_small: $(COV_DEPS) $(COV_UNIT_DEPS)
	$(call cov_build,$@,zvj_readout,$(COV_SMALL),$(COV_UNIT_FLAGS),dv/unit/readout_tb.cpp dv/model/zvj_model.cpp)

# RUNS AND REPORT

# The report is printed even when a run fails, and either failure fails the
# target. zvj_topo follows with its own runs and report (topo_coverage.mk),
# after the zvj runs so that no more than two jobs share the machine.
coverage: $(COV_BINS)
	@status=0; \
	export COV_DIR=$(COV_DIR) COV_TIMEOUT=$(COV_TIMEOUT); \
	bash $(COV_SRC)/run.sh $(COV_GRIDS) || status=1; \
	bash $(COV_SRC)/report.sh || status=1; \
	$(MAKE) --no-print-directory topo-coverage || status=1; \
	exit $$status

include $(COV_SRC)/topo_coverage.mk
