# Gate-level runs of the reduced zvj_topo netlist, included from the top Makefile

TOPO_GATESIM := build/gatesim/topo
TOPO_GATESIM_NETLIST := $(TOPO_GATESIM)/zvj_topo_reduced.v
TOPO_GATESIM_SPLIT := $(TOPO_GATESIM)/split
TOPO_GATESIM_SIM := $(TOPO_GATESIM)/zvj_topo_sim_gate
TOPO_GATESIM_VVP := $(TOPO_GATESIM)/zvj_topo_gate_reset_tb.vvp
TOPO_GATESIM_ALGO := $(patsubst N_ALGO=%,%,$(filter N_ALGO=%,$(TOPO_SMALL)))

# Each compare run takes the arguments of the RTL test of its name.
TOPO_GATESIM_TESTS ?= topo_random_small
TOPO_GATESIM_RESET_CYCLES := 8 1

.PHONY: topo-gatesim topo-gatesim-compare topo-gatesim-reset topo-gatesim-synth

# The report runs after a failed step too, and lists every step that did
# not pass. Results of an earlier build are removed first so they cannot
# stand in for a run that fails to start.
topo-gatesim:
	@rm -f $(foreach run,$(TOPO_GATESIM_TESTS) $(addprefix reset_,$(TOPO_GATESIM_RESET_CYCLES)),\
		$(TOPO_GATESIM)/$(run).log $(TOPO_GATESIM)/$(run).time)
	@status=0; \
	$(MAKE) --no-print-directory topo-gatesim-compare || status=1; \
	$(MAKE) --no-print-directory topo-gatesim-reset || status=1; \
	bash dv/gatesim/report.sh $(TOPO_GATESIM) "$(TOPO_GATESIM_RESET_CYCLES)" "$(TOPO_GATESIM_TESTS)" || status=1; \
	exit $$status

topo-gatesim-synth: $(TOPO_GATESIM_NETLIST)

# SYNTHESIS
# The flow takes the parameters as NAME VALUE pairs.
$(TOPO_GATESIM_NETLIST): $(TOPO_RTL_DEPS) syn/config.mk syn/zvj.sdc dv/gatesim/synth.sh
	@mkdir -p $(TOPO_GATESIM)
	rm -f $(TOPO_GATESIM)/cells
	ZVJ_GATESIM_TOP=zvj_topo ZVJ_FILELIST=rtl/zvj_topo.f ZVJ_PARAMS="$(subst =, ,$(TOPO_SMALL))" \
	ZVJ_GRID=full ZVJ_GATESIM_VARIANT=gatesim_topo_reduced ZVJ_GATESIM_LABEL="$(TOPO_SMALL)" \
		$(GATESIM_TIME) $(TOPO_GATESIM)/synth.time bash dv/gatesim/synth.sh $(abspath $@)

# VERILATOR BUILD
# The netlist has no module above GATESIM_BLOCK_CELLS, so the split gives
# no blocks and the harness is built with the whole netlist at the top.
$(TOPO_GATESIM_SPLIT)/blocks.mk: $(TOPO_GATESIM_NETLIST) dv/gatesim/split_netlist.py
	rm -rf $(TOPO_GATESIM_SPLIT)
	python3 dv/gatesim/split_netlist.py $< zvj_topo $(GATESIM_BLOCK_CELLS) $(TOPO_GATESIM_SPLIT)

$(TOPO_GATESIM_SIM): $(TOPO_GATESIM_SPLIT)/blocks.mk dv/gatesim/blocks.mk dv/gatesim/zvj_gate_flop.v $(TOPO_CXX_DEPS)
	rm -rf $(TOPO_GATESIM)/obj_sim $@
	$(GATESIM_TIME) $(TOPO_GATESIM)/verilate.time \
		$(MAKE) --no-print-directory -j 2 -f dv/gatesim/blocks.mk \
		TOP=zvj_topo SPLIT=$(abspath $(TOPO_GATESIM_SPLIT)) OUT=$(abspath $(TOPO_GATESIM)/obj_sim) \
		VERILATOR=$(TOPO_VERILATOR) CELLS="$(abspath $(GATESIM_VL_CELLS))" \
		TOP_CFLAGS="$(TOPO_CFLAGS) $(addprefix -DTOPO_,$(TOPO_SMALL))" \
		TOP_SOURCES="$(abspath $(TOPO_TB_SRCS) $(TOPO_MODEL_SRCS))" TARGET=$(abspath $@)

# COMPARE RUNS
# A line without --compare would check only the frame and APB rules, so it
# is refused.
topo_gatesim_compare_run = echo "$(1):"; \
	args=$$(sed -n 's/^$(1) zvj_topo_sim_small //p' dv/tests/tests.txt); \
	rm -f $(TOPO_GATESIM)/$(1).log $(TOPO_GATESIM)/$(1).time; \
	if [ -z "$$args" ]; then echo "topo-gatesim-compare: no $(1) line for zvj_topo_sim_small in dv/tests/tests.txt"; status=1; \
	elif ! grep -qw -- --compare <<<"$$args"; then echo "topo-gatesim-compare: $(1) runs without --compare"; status=1; \
	else \
	$(GATESIM_TIME) $(TOPO_GATESIM)/$(1).time $(TOPO_GATESIM_SIM) $$args \
		+verilator+rand+reset+2 +verilator+seed+1 >$(TOPO_GATESIM)/$(1).log 2>&1 </dev/null || status=1; \
	grep -E "^zvj_topo_sim: (frames opened|latency [0-9]+ cycles from|.*(failures|never reached)|[0-9]+ events passed)" \
		$(TOPO_GATESIM)/$(1).log; \
	grep -qE "^zvj_topo_sim: [1-9][0-9]* events passed, 0 failed$$" $(TOPO_GATESIM)/$(1).log || status=1; fi;

topo-gatesim-compare: $(TOPO_GATESIM_SIM)
	@status=0; \
	$(foreach test,$(TOPO_GATESIM_TESTS),$(call topo_gatesim_compare_run,$(test))) \
	exit $$status

# RESET FROM X
$(TOPO_GATESIM_VVP): $(TOPO_GATESIM_NETLIST) dv/gatesim/zvj_topo_gate_reset_tb.v
	rm -f $@
	$(GATESIM_TIME) $(TOPO_GATESIM)/iverilog.time \
		iverilog -g2012 -DZVJ_TOPO_N_ALGO=$(TOPO_GATESIM_ALGO) -o $@ -s zvj_topo_gate_reset_tb \
		dv/gatesim/zvj_topo_gate_reset_tb.v $(TOPO_GATESIM_NETLIST) $(GATESIM_CELLS) \
		>$(TOPO_GATESIM)/iverilog.log 2>&1 || { tail -n 20 $(TOPO_GATESIM)/iverilog.log; exit 1; }

topo-gatesim-reset: $(TOPO_GATESIM_VVP)
	@status=0; \
	for cycles in $(TOPO_GATESIM_RESET_CYCLES); do \
		rm -f $(TOPO_GATESIM)/reset_$$cycles.log $(TOPO_GATESIM)/reset_$$cycles.time; \
		$(GATESIM_TIME) $(TOPO_GATESIM)/reset_$$cycles.time vvp -n $< +reset_cycles=$$cycles \
			>$(TOPO_GATESIM)/reset_$$cycles.log 2>&1 </dev/null || status=1; \
		grep -E "zvj_topo_gate_reset_tb" $(TOPO_GATESIM)/reset_$$cycles.log || status=1; \
	done; \
	exit $$status
