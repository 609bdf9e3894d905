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

# One top-level test with L1As and records, compared with the model
GATESIM_TEST := --scenario readout --events 40 --seed 81 --compare --l1a-rate 1/1 \
	--l1a-latency 150 --daq-stall 0.3 --require matched

# Cell models warn about timing checks and port widths, so warnings are not fatal.
GATESIM_VFLAGS := --cc --exe --build -j 2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --top-module zvj_top

.PHONY: gatesim gatesim-compare gatesim-reset gatesim-synth gatesim-xtrace

# Each run can be made alone, and make -k gatesim runs the second when the
# first fails.
gatesim: gatesim-compare gatesim-reset
	@bash dv/gatesim/report.sh $(GATESIM)

gatesim-compare: $(GATESIM)/zvj_sim_gate
	@status=0; \
	$(GATESIM_TIME) $(GATESIM)/test.time $(GATESIM)/zvj_sim_gate $(GATESIM_TEST) \
		+verilator+rand+reset+2 +verilator+seed+1 >$(GATESIM)/test.log 2>&1 || status=1; \
	grep -E "records|events passed|failures$$" $(GATESIM)/test.log; \
	exit $$status

gatesim-reset: $(GATESIM)/zvj_gate_reset_tb.vvp
	@status=0; \
	$(GATESIM_TIME) $(GATESIM)/reset.time vvp -n $< >$(GATESIM)/reset.log 2>&1 || status=1; \
	grep -E "zvj_gate_reset_tb" $(GATESIM)/reset.log || status=1; \
	exit $$status

gatesim-synth: $(GATESIM_NETLIST)

# Names the flops behind each control output that is unknown after reset
gatesim-xtrace: $(GATESIM_NETLIST)
	bash dv/gatesim/x_trace.sh $(abspath $(GATESIM_NETLIST))

$(GATESIM_NETLIST): $(SIM_RTL_DEPS) $(wildcard rtl/*.f) syn/config.mk syn/zvj.sdc dv/gatesim/synth.sh
	@mkdir -p $(GATESIM)
	$(GATESIM_TIME) $(GATESIM)/synth.time bash dv/gatesim/synth.sh $(abspath $@)

$(GATESIM)/zvj_sim_gate: $(GATESIM_NETLIST) $(GATESIM_MACROS) dv/gatesim/zvj_gate_flop.v $(SIM_CXX_DEPS)
	$(GATESIM_TIME) $(GATESIM)/verilate.time \
		$(SIM_VERILATOR) $(GATESIM_VFLAGS) --Mdir $(GATESIM)/obj_sim \
		-CFLAGS "$(SIM_CFLAGS) $(addprefix -D,$(SIM_SMALL_GRID))" \
		-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
		-o $(abspath $@) $(abspath $(GATESIM_NETLIST) $(GATESIM_MACROS) $(GATESIM_VL_CELLS)) \
		$(abspath $(SIM_TB_SRCS) $(SIM_MODEL_SRCS))

$(GATESIM)/zvj_gate_reset_tb.vvp: $(GATESIM_NETLIST) $(GATESIM_MACROS) dv/gatesim/zvj_gate_reset_tb.v
	$(GATESIM_TIME) $(GATESIM)/iverilog.time \
		iverilog -g2012 -o $@ -s zvj_gate_reset_tb dv/gatesim/zvj_gate_reset_tb.v \
		$(GATESIM_NETLIST) $(GATESIM_MACROS) $(GATESIM_CELLS)
