# FORMAL, SymbiYosys proofs and their SVA twins in Verilator

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS ?= 2
FORMAL_PROOFS := topo.unshifted readout.content readout.control sort_topk.n4k3 topo.commit \
  topo.header readout.cover sort_topk.n3k2 sort_topk.control sort_topk.cover topo.timing topo.cover
FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(FORMAL_BUILD)/%.result)

SORT_SVA_RTL := rtl/zvj_pkg.sv rtl/zvj_sort_rank.sv rtl/zvj_sort_merge.sv rtl/zvj_sort_net.sv \
  rtl/zvj_sort_topk.sv $(FORMAL_DIR)/sort_topk_formal.sv $(FORMAL_DIR)/sort_topk_sva.sv \
  $(FORMAL_DIR)/sort_topk_tb.sv
SORT_SVA_SIZES := small:-GN_IN=3:-GK=2:-GKEY_W=4:-GPAY_W=2:-GLATENCY=9 \
  wide:-GN_IN=7:-GK=4:-GKEY_W=6:-GPAY_W=3:-GLATENCY=12

READOUT_SVA_RTL := rtl/zvj_pkg.sv rtl/zvj_fifo.sv rtl/zvj_ram_sp.sv rtl/zvj_readout_match.sv \
  rtl/zvj_readout_stream.sv rtl/zvj_readout.sv $(FORMAL_DIR)/readout_formal.sv \
  $(FORMAL_DIR)/readout_sva.sv $(FORMAL_DIR)/readout_tb.sv
# The proof size and the product size
READOUT_SVA_MODES := proof:-GSLOTS=4:-GEVENTS=2:-GEXPIRY=44:-GREFUSED=2 full:

TOPO_SVA_SRC := $(FORMAL_DIR)/topo_formal.sv $(FORMAL_DIR)/topo_sva.sv $(FORMAL_DIR)/topo_tb.sv
TOPO_SVA_SIZES := proof:-GN_JETS=2:-GN_EGS=1:-GN_TAUS=1:-GN_ALGO=2:-GN_ETA=32 full:

.PHONY: formal formal-proofs formal-sva FORCE

# PROOFS
# Each proof writes one result line. Anything but PASS fails the target, so
# an error, a time-out or an undecided proof never reads as a pass.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_RESULTS)
	-@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) -k formal-proofs
	@echo "formal summary:"
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$(FORMAL_BUILD)/$$proof.result; \
	  if [ -s $$result ]; then cat $$result; else echo "$$proof ERROR no result"; status=1; fi; \
	  [ -s $$result ] && [ "$$(awk '{print $$2}' $$result)" = PASS ] || status=1; \
	done; \
	exit $$status

formal-proofs: $(FORMAL_RESULTS)

$(FORMAL_BUILD)/%.result: FORCE
	@bash $(FORMAL_DIR)/run_proof.sh $(basename $*) $(subst .,,$(suffix $*)) $(FORMAL_BUILD) \
	  $(FORMAL_TIMEOUT)

FORCE:

# SVA RUNS
formal-sva:
	@mkdir -p $(FORMAL_BUILD)/sva
	@for size in $(SORT_SVA_SIZES); do \
	  name=$${size%%:*}; params=$$(echo $${size#*:} | tr ':' ' '); \
	  verilator --binary --timing --assert -j 2 -Wno-fatal --top-module sort_topk_tb $$params \
	    --Mdir $(FORMAL_BUILD)/sva/sort_$$name -o sort_$$name $(SORT_SVA_RTL) \
	    > $(FORMAL_BUILD)/sva/sort_$$name.log 2>&1 || { cat $(FORMAL_BUILD)/sva/sort_$$name.log; exit 1; }; \
	  $(FORMAL_BUILD)/sva/sort_$$name/sort_$$name > $(FORMAL_BUILD)/sva/sort_$$name.run 2>&1 \
	    || { tail -20 $(FORMAL_BUILD)/sva/sort_$$name.run; echo "formal-sva sort $$name: FAIL"; exit 1; }; \
	  grep -q "chosen key kept" $(FORMAL_BUILD)/sva/sort_$$name.run \
	    || { echo "formal-sva sort $$name: no summary"; exit 1; }; \
	  echo "formal-sva sort $$name: PASS, $$(grep 'chosen key kept' $(FORMAL_BUILD)/sva/sort_$$name.run)"; \
	done
	@for mode in $(READOUT_SVA_MODES); do \
	  name=$${mode%%:*}; params=$$(echo $${mode#*:} | tr ':' ' '); \
	  verilator --binary --timing --assert -j 2 -Wno-fatal $(SMALL_DEFS) --top-module readout_tb \
	    $$params --Mdir $(FORMAL_BUILD)/sva/readout_$$name -o readout_$$name $(READOUT_SVA_RTL) \
	    > $(FORMAL_BUILD)/sva/readout_$$name.log 2>&1 \
	    || { cat $(FORMAL_BUILD)/sva/readout_$$name.log; exit 1; }; \
	  $(FORMAL_BUILD)/sva/readout_$$name/readout_$$name > $(FORMAL_BUILD)/sva/readout_$$name.run 2>&1 \
	    || { tail -20 $(FORMAL_BUILD)/sva/readout_$$name.run; echo "formal-sva readout $$name: FAIL"; exit 1; }; \
	  grep -q "all checks fired" $(FORMAL_BUILD)/sva/readout_$$name.run \
	    || { tail -5 $(FORMAL_BUILD)/sva/readout_$$name.run; echo "formal-sva readout $$name: FAIL"; exit 1; }; \
	  echo "formal-sva readout $$name: PASS, $$(grep 'records, word 0' $(FORMAL_BUILD)/sva/readout_$$name.run)"; \
	done
	@for size in $(TOPO_SVA_SIZES); do \
	  name=$${size%%:*}; params=$$(echo $${size#*:} | tr ':' ' '); \
	  verilator --binary --timing --assert -j 2 -Wno-fatal --top-module topo_tb $$params \
	    --Mdir $(FORMAL_BUILD)/sva/topo_$$name -o topo_$$name -f rtl/zvj_topo.f $(TOPO_SVA_SRC) \
	    > $(FORMAL_BUILD)/sva/topo_$$name.log 2>&1 || { cat $(FORMAL_BUILD)/sva/topo_$$name.log; exit 1; }; \
	  $(FORMAL_BUILD)/sva/topo_$$name/topo_$$name > $(FORMAL_BUILD)/sva/topo_$$name.run 2>&1 \
	    || { tail -20 $(FORMAL_BUILD)/sva/topo_$$name.run; echo "formal-sva topo $$name: FAIL"; exit 1; }; \
	  grep -q "all checks fired" $(FORMAL_BUILD)/sva/topo_$$name.run \
	    || { tail -5 $(FORMAL_BUILD)/sva/topo_$$name.run; echo "formal-sva topo $$name: FAIL"; exit 1; }; \
	  echo "formal-sva topo $$name: PASS, $$(grep ' decisions, ' $(FORMAL_BUILD)/sva/topo_$$name.run)"; \
	done
