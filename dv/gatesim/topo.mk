# Gate-level runs of the reduced zvj_topo netlist, included from the top Makefile

TOPO_GATESIM := build/gatesim/topo
TOPO_GATESIM_NETLIST := $(TOPO_GATESIM)/zvj_topo_reduced.v

.PHONY: topo-gatesim topo-gatesim-compare topo-gatesim-reset topo-gatesim-synth

topo-gatesim-synth: $(TOPO_GATESIM_NETLIST)

# SYNTHESIS
# The flow takes the parameters as NAME VALUE pairs.
$(TOPO_GATESIM_NETLIST): $(TOPO_RTL_DEPS) syn/config.mk syn/zvj.sdc dv/gatesim/synth.sh
	@mkdir -p $(TOPO_GATESIM)
	ZVJ_GATESIM_TOP=zvj_topo ZVJ_FILELIST=rtl/zvj_topo.f ZVJ_PARAMS="$(subst =, ,$(TOPO_SMALL))" \
	ZVJ_GRID=full ZVJ_GATESIM_VARIANT=gatesim_topo_reduced ZVJ_GATESIM_LABEL="$(TOPO_SMALL)" \
		$(GATESIM_TIME) $(TOPO_GATESIM)/synth.time bash dv/gatesim/synth.sh $(abspath $@)
