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

# One top-level test with L1As and records, compared with the model. Gains,
# tower masks and isolation tables come from files, and a slow DAQ with
# BUSY_THRESHOLD at 4 raises o_busy.
# The arguments are those of the RTL test gatesim_stimulus_small, so that CI
# notices when the stimulus stops meeting the checks below.
GATESIM_TEST := $(shell sed -n 's/^gatesim_stimulus_small zvj_sim_small //p' dv/tests/tests.txt)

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
	@bash dv/gatesim/report.sh $(GATESIM) "$(GATESIM_RESET_CYCLES)"

# The run must also have compared at least GATESIM_MIN_EVENTS events with
# jets, clusters and sums, sent at least one record, seen o_busy rise at the
# port and seen isolated and non-isolated clusters of both kinds.
GATESIM_MIN_EVENTS := 20

gatesim-compare: $(GATESIM)/zvj_sim_gate
	@test -n "$(strip $(GATESIM_TEST))" || { echo "gatesim-compare: no gatesim_stimulus_small line in dv/tests/tests.txt"; exit 1; }
	@status=0; \
	$(GATESIM_TIME) $(GATESIM)/test.time $(GATESIM)/zvj_sim_gate $(GATESIM_TEST) \
		+verilator+rand+reset+2 +verilator+seed+1 >$(GATESIM)/test.log 2>&1 || status=1; \
	grep -E "with jets|records|o_busy rose|isolation (e/gamma|tau):|events passed|failures$$" $(GATESIM)/test.log; \
	awk -v least=$(GATESIM_MIN_EVENTS) ' \
		/^zvj_sim: expected [0-9]+ events with jets/ { objects = $$3 } \
		/^zvj_sim: readout: [0-9]+ records/ { records = $$3 } \
		/^zvj_sim: readout: o_busy rose [0-9]+ times/ { rises = $$5 } \
		/^zvj_sim: isolation (e\/gamma|tau): [0-9]+ isolated, [0-9]+ not isolated,/ { \
			kind = $$3; sub(/:$$/, "", kind); isolated[kind] = $$4; not_isolated[kind] = $$6 } \
		/^zvj_sim: [0-9]+ events passed, 0 failed$$/ { passed = $$2 } \
		END { \
			if (objects == "" || records == "" || passed == "" || rises == "" || \
			    !("e/gamma" in isolated) || !("tau" in isolated)) { \
				print "gatesim-compare: summary lines missing"; exit 1 } \
			bad = 0; \
			if (objects < least || passed < least || records < 1) { \
				printf "gatesim-compare: %d events with objects, %d passed, %d records\n", objects, passed, records; \
				bad = 1 } \
			if (rises < 1) { print "gatesim-compare: o_busy never rose"; bad = 1 } \
			for (kind in isolated) \
				if (isolated[kind] < 1 || not_isolated[kind] < 1) { \
					printf "gatesim-compare: %s clusters: %d isolated, %d not isolated\n", \
						kind, isolated[kind], not_isolated[kind]; \
					bad = 1 } \
			exit bad \
		}' $(GATESIM)/test.log || status=1; \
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
		SPLIT=$(abspath $(GATESIM_SPLIT)) OUT=$(abspath $(GATESIM)/obj_sim) VERILATOR=$(SIM_VERILATOR) \
		CELLS="$(abspath $(GATESIM_VL_CELLS) $(GATESIM_MACROS))" \
		TOP_CFLAGS="$(SIM_CFLAGS) $(addprefix -D,$(SIM_SMALL_GRID))" \
		TOP_SOURCES="$(abspath $(SIM_TB_SRCS) $(SIM_MODEL_SRCS))" TARGET=$(abspath $@)

$(GATESIM)/zvj_gate_reset_tb.vvp: $(GATESIM_NETLIST) $(GATESIM_MACROS) dv/gatesim/zvj_gate_reset_tb.v
	$(GATESIM_TIME) $(GATESIM)/iverilog.time \
		iverilog -g2012 -o $@ -s zvj_gate_reset_tb dv/gatesim/zvj_gate_reset_tb.v \
		$(GATESIM_NETLIST) $(GATESIM_MACROS) $(GATESIM_CELLS)
