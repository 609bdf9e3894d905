# Verilator build of the split netlist, run by gatesim.mk as a sub-make with
# SPLIT, OUT, VERILATOR, CELLS, TOP_CFLAGS, TOP_SOURCES and TARGET set

include $(SPLIT)/blocks.mk

TOP ?= zvj_top

# Cell models warn about timing checks and port widths, so warnings are not
# fatal. Functions are split small, because the C++ compiler slows down far
# more than linearly on long functions.
VFLAGS := --cc --no-timing --x-assign unique --x-initial unique \
	--output-split 20000 --output-split-cfuncs 1000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	-Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD

library = $(OUT)/$(1)/lib$(1).a
wrappers = $(foreach child,$(GATESIM_CHILDREN_$(1)),$(OUT)/$(child)/$(child).sv)

.PHONY: all
all: $(TARGET)

# BLOCKS
# A block reads the wrappers of the blocks below it, and -y finds the rest
# of its modules in SPLIT, so it parses only its own part of the netlist.
define block_rule
$(call library,$(1)): $(SPLIT)/$(1).v $(foreach child,$(GATESIM_CHILDREN_$(1)),$(call library,$(child)))
	rm -rf $(OUT)/$(1) && mkdir -p $(OUT)
	$(VERILATOR) $(VFLAGS) --build -j 1 --lib-create $(1) --top-module $(1) --Mdir $(OUT)/$(1) \
		-y $(SPLIT) $(call wrappers,$(1)) $(CELLS) $(SPLIT)/$(1).v >$(OUT)/$(1).log 2>&1 \
		|| { tail -n 20 $(OUT)/$(1).log; exit 1; }
	@grep -h "Walltime" $(OUT)/$(1).log | sed "s/^- Verilator/$(1)/"
endef

$(foreach block,$(GATESIM_BLOCKS),$(eval $(call block_rule,$(block))))

# TOP
# The harness with the top, linked with every block library. A parent comes
# before its children in the link. Verilator makes only the last folder of
# --Mdir, and with no blocks nothing else has made OUT.
$(TARGET): $(foreach block,$(GATESIM_BLOCKS),$(call library,$(block)))
	rm -rf $(OUT)/$(TOP) && mkdir -p $(OUT)
	$(VERILATOR) $(VFLAGS) --exe --build -j 2 --top-module $(TOP) --Mdir $(OUT)/$(TOP) \
		-CFLAGS "$(TOP_CFLAGS)" -o $(TARGET) -y $(SPLIT) $(call wrappers,$(TOP)) \
		$(CELLS) $(SPLIT)/$(TOP).v $(TOP_SOURCES) \
		$(foreach block,$(GATESIM_LINK_ORDER),$(call library,$(block)))
