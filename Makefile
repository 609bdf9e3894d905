# zvj build, lint, elaboration and tests

SHELL := /bin/bash
BUILD := build
SMALL_DEFS := +define+ZVJ_N_ETA=16 +define+ZVJ_N_PHI=24
SLANG_SMALL := -DZVJ_N_ETA=16 -DZVJ_N_PHI=24
RTL_SRC := $(shell sed -e 's/\#.*//' rtl/zvj.f)
VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/zvj.vlt
TOPO_REDUCED := N_JETS=4 N_EGS=2 N_TAUS=2 N_ALGO=4 N_ETA=32
export TMPDIR ?= /tmp

# Verilator builds share one compiler cache, so the mutant builds only
# recompile what their change touches.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif

.PHONY: all ci lint elab test test-full topo-test-all mutants synth topo-synth pnr pnr-report pnr-retime clean

all: test

# Stages run one after another, each with the jobs given to make, so the
# time-limited proofs never share the cores with a build. The 16 x 24 tests
# run once, in the coverage build, which fails on a failing test as make test
# does.
ci:
	$(MAKE) lint elab
	$(MAKE) test-full
	$(MAKE) topo-test-all
	$(MAKE) coverage
	$(MAKE) formal
	$(MAKE) formal-sva
	$(MAKE) mutants

# LINT
lint:
	$(VERILATOR_LINT) -f rtl/zvj.f --top-module zvj_top
	$(VERILATOR_LINT) $(SMALL_DEFS) -f rtl/zvj.f --top-module zvj_top
	slang --quiet -Weverything -Werror -f rtl/zvj.f --top zvj_top
	slang --quiet -Weverything -Werror $(SLANG_SMALL) -f rtl/zvj.f --top zvj_top
	$(VERILATOR_LINT) +define+ZVJ_ASAP7_MACROS dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v -f rtl/zvj.f --top-module zvj_top
	slang --quiet -Weverything -Werror -DZVJ_ASAP7_MACROS dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v -f rtl/zvj.f --top zvj_top
	verilator --lint-only -Wall -f rtl/zvj_topo.f --top-module zvj_topo
	verilator --lint-only -Wall $(addprefix -G,$(TOPO_REDUCED)) -f rtl/zvj_topo.f --top-module zvj_topo
	slang --quiet -Weverything -Werror -f rtl/zvj_topo.f --top zvj_topo
	slang --quiet -Weverything -Werror $(addprefix -G ,$(TOPO_REDUCED)) -f rtl/zvj_topo.f --top zvj_topo
	python3 luts/make_topo_tables.py --check

# ELABORATION
elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p 'read_slang -DSYNTHESIS -f rtl/zvj.f --top zvj_top; script syn/elab.ys'
	yosys -q -l $(BUILD)/elab_small.log -p 'read_slang -DSYNTHESIS $(SLANG_SMALL) -f rtl/zvj.f --top zvj_top; script syn/elab.ys'
	yosys -q -l $(BUILD)/elab_topo.log -p 'read_slang -DSYNTHESIS -f rtl/zvj_topo.f --top zvj_topo; script syn/elab.ys'
	yosys -q -l $(BUILD)/elab_topo_reduced.log -p 'read_slang -DSYNTHESIS $(addprefix -G ,$(TOPO_REDUCED)) -f rtl/zvj_topo.f --top zvj_topo; script syn/elab.ys'

# TESTS
include dv/sim.mk
include dv/unit/unit.mk
include dv/model/model.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/gatesim/gatesim.mk
include dv/topo/model.mk
include dv/topo/regs.mk
include dv/topo/sched.mk
include dv/topo/sim.mk
include dv/gatesim/topo.mk

test: $(BUILD)/zvj_sim $(BUILD)/zvj_sim_small unit-test model-check regs-header-check \
  $(BUILD)/zvj_topo_sim $(BUILD)/zvj_topo_sim_small topo-checks
	bash dv/run_tests.sh

test-full: $(BUILD)/zvj_sim unit-test model-check regs-header-check
	TEST_BINARIES=zvj_sim bash dv/run_tests.sh

# zvj_topo: model self-check, unit testbenches, header check, then its
# top-level tests
topo-checks: topo-model-check topo-pair-tb topo-sched-check topo-regs-header-check

topo-test-all: topo-checks
	$(MAKE) topo-test

# MUTANTS
# Every row of dv/mutants/mutants.tsv, MUTANT_JOBS at a time.
mutants:
	bash dv/mutants/run.sh

# SYNTHESIS (full size) AND LAYOUT (zvj units at 16 x 24, zvj_topo units at
# full size), outside CI
# RUN names lines of syn/pnr_runs.txt; without it every run is made or reported.
synth:
	bash syn/synth.sh

topo-synth:
	ZVJ_FILELIST=rtl/zvj_topo.f ZVJ_SYNTH_VARIANT=zvj_topo bash syn/synth.sh zvj_topo

pnr:
	bash syn/pnr.sh $(RUN)

pnr-report:
	python3 syn/pnr_report.py $(RUN)

# Times the final databases of the named runs against the SDC of this tree.
pnr-retime:
	bash syn/pnr_retime.sh $(RUN)

clean:
	rm -rf $(BUILD)
