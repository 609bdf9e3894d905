# Gate-level runs of the 16 x 24 netlist, included from the top Makefile

FLOW_HOME ?= /opt/orfs/flow
GATESIM := build/gatesim
GATESIM_NETLIST := $(GATESIM)/zvj_top_small.v
GATESIM_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_CELLS := $(wildcard $(GATESIM_CELL_DIR)/*RVT*.v) $(GATESIM_CELL_DIR)/empty.v
GATESIM_MACROS := dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v

# Verilator expands the UDP tables of the platform flop for every instance,
# which makes about four times the C++ of a plain flop, so its build takes
# the flop from dv/gatesim/zvj_gate_flop.v. Icarus runs the platform model.
GATESIM_VL_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(GATESIM_CELLS)) dv/gatesim/zvj_gate_flop.v
GATESIM_TIME := /usr/bin/time -v -o

# COMPARE RUNS
# Each run takes the arguments of the RTL test of its name, so that CI
# notices when a stimulus stops meeting the bounds below.
#  - gatesim_stimulus_small: L1As and records, gains, tower masks and
#    isolation tables from files, and a slow DAQ with BUSY_THRESHOLD at 4
#    that raises o_busy
#  - gatesim_links_small: lane faults of every kind on fully occupied
#    events, with saturated towers and L1As
#  - gatesim_bx_split_small: lanes split between BX IDs, with L1As
#  - gatesim_isolation_small: clusters at and one above their table entry,
#    also at ET 256 or more
GATESIM_TESTS := gatesim_stimulus_small gatesim_links_small gatesim_bx_split_small gatesim_isolation_small

# BLOCKS
# Verilator holds about 5 GB once it has read the whole 78 MB netlist, and
# the flat build had not finished after 30 minutes. With --hierarchical
# every block's run reads the whole netlist again. So the netlist is split
# into one file per module, and every module of at least GATESIM_BLOCK_CELLS
# cells, with its children too small to stand alone, is verilated and
# compiled alone as a library (--lib-create, as --hierarchical does for a
# block), two at a time. The harness then links them under zvj_top.
GATESIM_BLOCK_CELLS ?= 20000
GATESIM_SPLIT := $(GATESIM)/split

.PHONY: gatesim gatesim-compare gatesim-reset gatesim-synth gatesim-xtrace

# Each run can be made alone, and make -k gatesim runs the second when the
# first fails.
gatesim: gatesim-compare gatesim-reset
	@bash dv/gatesim/report.sh $(GATESIM) "$(GATESIM_RESET_CYCLES)" "$(GATESIM_TESTS)"

# Lower bounds on the summary of each run, read by compare_check.awk
GATESIM_LEAST_gatesim_stimulus_small := passed=20 objects=20 records=1 busy_rises=1 \
	eg_isolated=1 eg_not_isolated=1 tau_isolated=1 tau_not_isolated=1
GATESIM_LEAST_gatesim_links_small := passed=20 objects=20 records=1 \
	SAT=1 LINK_ERROR=1 LOST_VALID=1 TRAILER=1 header_errors=1 trailer_errors=1
GATESIM_LEAST_gatesim_bx_split_small := passed=20 objects=10 records=1 BX_SPLIT=1
GATESIM_LEAST_gatesim_isolation_small := passed=20 objects=20 SAT=1 \
	eg_isolated=1 eg_not_isolated=1 eg_at_entry=1 eg_above_entry=1 eg_high_et=1 \
	tau_isolated=1 tau_not_isolated=1 tau_at_entry=1 tau_above_entry=1 tau_high_et=1

# One compare run as a line of shell, setting status on a failure
gatesim_compare_run = echo "$(1):"; \
	args=$$(sed -n 's/^$(1) zvj_sim_small //p' dv/tests/tests.txt); \
	if [ -z "$$args" ]; then echo "gatesim-compare: no $(1) line in dv/tests/tests.txt"; status=1; else \
	$(GATESIM_TIME) $(GATESIM)/$(1).time $(GATESIM)/zvj_sim_gate $$args \
		+verilator+rand+reset+2 +verilator+seed+1 >$(GATESIM)/$(1).log 2>&1 || status=1; \
	grep -E "^zvj_sim: (expected|readout: [0-9]+ records|readout: o_busy rose|isolation (e/gamma|tau):|[0-9]+ events passed)|failures$$" \
		$(GATESIM)/$(1).log; \
	awk -v test=$(1) -v least="$(GATESIM_LEAST_$(1))" -f dv/gatesim/compare_check.awk \
		$(GATESIM)/$(1).log || status=1; fi;

gatesim-compare: $(GATESIM)/zvj_sim_gate
	@status=0; \
	$(foreach test,$(GATESIM_TESTS),$(call gatesim_compare_run,$(test))) \
	exit $$status

# Reset lengths of the reset check, in cycles. One cycle is the shortest
# reset the synchronous reset allows.
GATESIM_RESET_CYCLES := 8 1

gatesim-reset: $(GATESIM)/zvj_gate_reset_tb.vvp
	@status=0; \
	for cycles in $(GATESIM_RESET_CYCLES); do \
		$(GATESIM_TIME) $(GATESIM)/reset_$$cycles.time vvp -n $< +reset_cycles=$$cycles \
			>$(GATESIM)/reset_$$cycles.log 2>&1 || status=1; \
		grep -E "zvj_gate_reset_tb" $(GATESIM)/reset_$$cycles.log || status=1; \
	done; \
	exit $$status

gatesim-synth: $(GATESIM_NETLIST)

# Names the flops behind each control output that is unknown after reset
gatesim-xtrace: $(GATESIM_NETLIST)
	bash dv/gatesim/x_trace.sh $(abspath $(GATESIM_NETLIST))

$(GATESIM_NETLIST): $(SIM_RTL_DEPS) $(wildcard rtl/*.f) syn/config.mk syn/zvj.sdc dv/gatesim/synth.sh
	@mkdir -p $(GATESIM)
	$(GATESIM_TIME) $(GATESIM)/synth.time bash dv/gatesim/synth.sh $(abspath $@)

$(GATESIM_SPLIT)/blocks.mk: $(GATESIM_NETLIST) dv/gatesim/split_netlist.py
	rm -rf $(GATESIM_SPLIT)
	python3 dv/gatesim/split_netlist.py $< zvj_top $(GATESIM_BLOCK_CELLS) $(GATESIM_SPLIT)

# Blocks and top are timed as one step.
$(GATESIM)/zvj_sim_gate: $(GATESIM_SPLIT)/blocks.mk dv/gatesim/blocks.mk $(GATESIM_MACROS) \
		dv/gatesim/zvj_gate_flop.v $(SIM_CXX_DEPS)
	rm -rf $(GATESIM)/obj_sim
	$(GATESIM_TIME) $(GATESIM)/verilate.time \
		$(MAKE) --no-print-directory -j 2 -f dv/gatesim/blocks.mk \
		TOP=zvj_top SPLIT=$(abspath $(GATESIM_SPLIT)) OUT=$(abspath $(GATESIM)/obj_sim) VERILATOR=$(SIM_VERILATOR) \
		CELLS="$(abspath $(GATESIM_VL_CELLS) $(GATESIM_MACROS))" \
		TOP_CFLAGS="$(SIM_CFLAGS) $(addprefix -D,$(SIM_SMALL_GRID))" \
		TOP_SOURCES="$(abspath $(SIM_TB_SRCS) $(SIM_MODEL_SRCS))" TARGET=$(abspath $@)

$(GATESIM)/zvj_gate_reset_tb.vvp: $(GATESIM_NETLIST) $(GATESIM_MACROS) dv/gatesim/zvj_gate_reset_tb.v
	$(GATESIM_TIME) $(GATESIM)/iverilog.time \
		iverilog -g2012 -o $@ -s zvj_gate_reset_tb dv/gatesim/zvj_gate_reset_tb.v \
		$(GATESIM_NETLIST) $(GATESIM_MACROS) $(GATESIM_CELLS)
