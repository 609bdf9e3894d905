# SCHEDULE CHECK OF zvj_topo_sched at the full, reduced and proof sizes

BUILD ?= build
TOPO_SCHED_TB := dv/topo/sched_tb.cpp
TOPO_SCHED_RTL := rtl/zvj_topo_pkg.sv rtl/zvj_topo_sched.sv
TOPO_SCHED_SEEDS ?= 1 2 3
TOPO_SCHED_EVENTS ?= 60

# name: N_JETS N_EGS N_TAUS N_ALGO
TOPO_SCHED_SIZES := full:12:8:8:8 reduced:4:2:2:4 proof:2:1:1:2
topo_sched_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(TOPO_SCHED_SIZES))))
TOPO_SCHED_BINS := $(foreach size,$(TOPO_SCHED_SIZES),\
  $(BUILD)/topo_sched_tb/$(firstword $(subst :, ,$(size)))/sched_tb)

.PHONY: topo-sched-check

$(BUILD)/topo_sched_tb/%/sched_tb: $(TOPO_SCHED_TB) $(TOPO_SCHED_RTL) dv/topo/sched.mk
	@mkdir -p $(BUILD)/topo_sched_tb/$*/obj
	verilator --cc --exe --build -j 2 --assert -Wno-fatal \
	  --top-module zvj_topo_sched --Mdir $(BUILD)/topo_sched_tb/$*/obj -o $(abspath $@) \
	  -GN_JETS=$(call topo_sched_field,$*,2) -GN_EGS=$(call topo_sched_field,$*,3) \
	  -GN_TAUS=$(call topo_sched_field,$*,4) -GN_ALGO=$(call topo_sched_field,$*,5) \
	  -CFLAGS -O1 \
	  -CFLAGS -DSCHED_N_JETS=$(call topo_sched_field,$*,2) \
	  -CFLAGS -DSCHED_N_EGS=$(call topo_sched_field,$*,3) \
	  -CFLAGS -DSCHED_N_TAUS=$(call topo_sched_field,$*,4) \
	  -CFLAGS -DSCHED_N_ALGO=$(call topo_sched_field,$*,5) \
	  $(TOPO_SCHED_RTL) $(CURDIR)/$(TOPO_SCHED_TB) \
	  > $(BUILD)/topo_sched_tb/$*/build.log 2>&1 || { cat $(BUILD)/topo_sched_tb/$*/build.log; exit 1; }

# Every size runs at each seed, and the target fails when one run does.
topo-sched-check: $(TOPO_SCHED_BINS)
	@status=0; \
	for bin in $(TOPO_SCHED_BINS); do \
	  for seed in $(TOPO_SCHED_SEEDS); do \
	    log=$$bin.$$seed.log; \
	    $$bin +seed=$$seed +events=$(TOPO_SCHED_EVENTS) > $$log 2>&1 || status=1; \
	    echo "$$(basename $$(dirname $$bin)) seed $$seed: $$(tail -n 1 $$log)"; \
	  done; \
	done; \
	exit $$status
