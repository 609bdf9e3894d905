# UNIT TESTBENCHES, zvj_jet, zvj_sort, zvj_cordic, zvj_readout and zvj_sums

BUILD ?= build
UNIT_DIR := dv/unit
UNIT_SMALL := -DZVJ_N_ETA=16 -DZVJ_N_PHI=24
UNIT_SEEDS ?= 1 2 3
UNIT_EVENTS ?= 300

# A unit file list may name its files from the repository root or from rtl/.
# The package is always compiled first and only once.
unit_list = $(if $(wildcard rtl/$(1).f),\
  $(foreach f,$(filter-out %zvj_pkg.sv,$(shell sed -e 's/\#.*//' -e 's://.*::' rtl/$(1).f)),\
    $(if $(wildcard $(f)),$(f),rtl/$(f))),\
  rtl/$(1).sv)

UNIT_JET_RTL = rtl/zvj_pkg.sv $(call unit_list,zvj_jet)
UNIT_SORT_RTL = rtl/zvj_pkg.sv $(call unit_list,zvj_sort)
UNIT_CORDIC_RTL = rtl/zvj_pkg.sv $(call unit_list,zvj_cordic)
UNIT_READOUT_RTL = rtl/zvj_pkg.sv $(call unit_list,zvj_readout)
UNIT_SUMS_RTL = rtl/zvj_pkg.sv $(call unit_list,zvj_sums)

# The CORDIC is built at the XY_W that zvj_sums gives it at each grid.
UNIT_CORDIC_IN_W := 42
UNIT_CORDIC_IN_W_SMALL := 39

# The model is linked when present. The jet testbench then takes its
# expected jets from zvj::find_jets and keeps its own rules as a cross-check.
UNIT_MODEL := $(wildcard dv/model/zvj_model.cpp)
UNIT_MODEL_FLAGS := $(if $(UNIT_MODEL),-CFLAGS -DZVJ_HAVE_MODEL -CFLAGS -I$(CURDIR)/dv/model)
UNIT_TB_DEPS := $(wildcard $(UNIT_DIR)/*.h) $(UNIT_DIR)/unit.mk $(UNIT_MODEL) \
  $(wildcard dv/model/zvj_model.h)

UNIT_OPT ?= -O2
UNIT_GROUPS ?= 64
UNIT_VERILATOR := verilator --cc --exe --build -j 2 --assert --output-groups $(UNIT_GROUPS) \
  --x-assign unique --x-initial unique -Wno-fatal \
  -CFLAGS $(UNIT_OPT) -MAKEFLAGS "OPT_FAST=$(UNIT_OPT) OPT_GLOBAL=$(UNIT_OPT)" \
  -CFLAGS -I$(CURDIR)/$(UNIT_DIR) $(UNIT_MODEL_FLAGS)

# unit_build: binary, obj dir, top, tb source, grid defines, rtl files
define unit_build
	@mkdir -p $(dir $(1)) $(2)
	$(UNIT_VERILATOR) --top-module $(3) --Mdir $(2) -o $(abspath $(1)) \
	  $(4:-D%=+define+%) $(4:%=-CFLAGS %) $(6) \
	  $(CURDIR)/$(5) $(if $(UNIT_MODEL),$(CURDIR)/$(UNIT_MODEL)) \
	  > $(2)/build.log 2>&1 || { cat $(2)/build.log; exit 1; }
endef

# The ring8 build shrinks the readout itself, on the small grid.
UNIT_READOUT_RING8 := SLOTS=8 EVENTS=2 EXPIRY=300 REFUSED=2

UNIT_BINS := $(BUILD)/jet_tb/jet_tb $(BUILD)/jet_tb/jet_tb_small \
  $(BUILD)/sort_tb/sort_tb $(BUILD)/sort_tb/sort_tb_small \
  $(BUILD)/cordic_tb/cordic_tb $(BUILD)/cordic_tb/cordic_tb_small \
  $(BUILD)/readout_tb/readout_tb $(BUILD)/readout_tb/readout_tb_small \
  $(BUILD)/readout_tb/readout_tb_ring8 \
  $(BUILD)/sums_tb/sums_tb $(BUILD)/sums_tb/sums_tb_small

.PHONY: unit-build unit-test

unit-build: $(UNIT_BINS)

$(BUILD)/jet_tb/jet_tb: $(UNIT_DIR)/jet_tb.cpp $(UNIT_TB_DEPS) $(UNIT_JET_RTL)
	$(call unit_build,$@,$(BUILD)/obj_jet_tb/full,zvj_jet,,$<,$(UNIT_JET_RTL))

$(BUILD)/jet_tb/jet_tb_small: $(UNIT_DIR)/jet_tb.cpp $(UNIT_TB_DEPS) $(UNIT_JET_RTL)
	$(call unit_build,$@,$(BUILD)/obj_jet_tb/small,zvj_jet,$(UNIT_SMALL),$<,$(UNIT_JET_RTL))

$(BUILD)/sort_tb/sort_tb: $(UNIT_DIR)/sort_tb.cpp $(UNIT_TB_DEPS) $(UNIT_SORT_RTL)
	$(call unit_build,$@,$(BUILD)/obj_sort_tb/full,zvj_sort,,$<,$(UNIT_SORT_RTL))

$(BUILD)/sort_tb/sort_tb_small: $(UNIT_DIR)/sort_tb.cpp $(UNIT_TB_DEPS) $(UNIT_SORT_RTL)
	$(call unit_build,$@,$(BUILD)/obj_sort_tb/small,zvj_sort,$(UNIT_SMALL),$<,$(UNIT_SORT_RTL))

$(BUILD)/cordic_tb/cordic_tb: $(UNIT_DIR)/cordic_tb.cpp $(UNIT_TB_DEPS) $(UNIT_CORDIC_RTL)
	$(call unit_build,$@,$(BUILD)/obj_cordic_tb/full,zvj_cordic,\
	  -DZVJ_CORDIC_IN_W=$(UNIT_CORDIC_IN_W),$<,\
	  -GIN_W=$(UNIT_CORDIC_IN_W) $(UNIT_CORDIC_RTL))

$(BUILD)/cordic_tb/cordic_tb_small: $(UNIT_DIR)/cordic_tb.cpp $(UNIT_TB_DEPS) $(UNIT_CORDIC_RTL)
	$(call unit_build,$@,$(BUILD)/obj_cordic_tb/small,zvj_cordic,\
	  $(UNIT_SMALL) -DZVJ_CORDIC_IN_W=$(UNIT_CORDIC_IN_W_SMALL),$<,\
	  -GIN_W=$(UNIT_CORDIC_IN_W_SMALL) $(UNIT_CORDIC_RTL))

$(BUILD)/readout_tb/readout_tb: $(UNIT_DIR)/readout_tb.cpp $(UNIT_TB_DEPS) $(UNIT_READOUT_RTL)
	$(call unit_build,$@,$(BUILD)/obj_readout_tb/full,zvj_readout,,$<,$(UNIT_READOUT_RTL))

$(BUILD)/readout_tb/readout_tb_small: $(UNIT_DIR)/readout_tb.cpp $(UNIT_TB_DEPS) $(UNIT_READOUT_RTL)
	$(call unit_build,$@,$(BUILD)/obj_readout_tb/small,zvj_readout,$(UNIT_SMALL),$<,$(UNIT_READOUT_RTL))

$(BUILD)/readout_tb/readout_tb_ring8: $(UNIT_DIR)/readout_tb.cpp $(UNIT_TB_DEPS) $(UNIT_READOUT_RTL)
	$(call unit_build,$@,$(BUILD)/obj_readout_tb/ring8,zvj_readout,\
	  $(UNIT_SMALL) $(UNIT_READOUT_RING8:%=-DREADOUT_%),$<,\
	  $(UNIT_READOUT_RING8:%=-G%) $(UNIT_READOUT_RTL))

$(BUILD)/sums_tb/sums_tb: $(UNIT_DIR)/sums_tb.cpp $(UNIT_TB_DEPS) $(UNIT_SUMS_RTL)
	$(call unit_build,$@,$(BUILD)/obj_sums_tb/full,zvj_sums,,$<,$(UNIT_SUMS_RTL))

$(BUILD)/sums_tb/sums_tb_small: $(UNIT_DIR)/sums_tb.cpp $(UNIT_TB_DEPS) $(UNIT_SUMS_RTL)
	$(call unit_build,$@,$(BUILD)/obj_sums_tb/small,zvj_sums,$(UNIT_SMALL),$<,$(UNIT_SUMS_RTL))

# Every binary runs the directed list and random events at each seed. A run
# fails on any mismatch, and the target fails when one run does.
unit-test: $(UNIT_BINS)
	@status=0; \
	for bin in $(UNIT_BINS); do \
	  for test in directed random; do \
	    for seed in $(UNIT_SEEDS); do \
	      log=$$bin.$$test.$$seed.log; \
	      $$bin +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	        +test=$$test +events=$(UNIT_EVENTS) > $$log 2>&1 || status=1; \
	      echo "$$(basename $$bin) $$test seed $$seed: $$(tail -n 1 $$log)"; \
	    done; \
	  done; \
	done; \
	exit $$status
