# REGISTER HEADER CHECK OF ZVJ_TOPO
# The C header is compared with the register constants of the model and with
# the register map, and it must compile as C99 on its own.

TOPO_REGS_HEADER := sw/zvj_topo_regs.h
TOPO_REGS_CHECK_SRCS := dv/topo/regs_header_check.cpp
TOPO_REGS_CHECK_DEPS := $(TOPO_REGS_CHECK_SRCS) $(TOPO_REGS_HEADER) dv/topo/topo_model.h
TOPO_REGS_CHECK_CXXFLAGS := -std=c++17 -O2 -Wall -Werror -Isw -Idv/topo
TOPO_REGS_C99_FLAGS := -std=c99 -Wall -Wextra -Wpedantic -Werror

.PHONY: topo-regs-header-check

topo-regs-header-check: $(BUILD)/topo_regs_header_check $(BUILD)/topo_regs_header_c99.o
	$(BUILD)/topo_regs_header_check

$(BUILD)/topo_regs_header_check: $(TOPO_REGS_CHECK_DEPS)
	@mkdir -p $(BUILD)
	$(CXX) $(TOPO_REGS_CHECK_CXXFLAGS) -o $@ $(TOPO_REGS_CHECK_SRCS) -lm

$(BUILD)/topo_regs_header_c99.o: $(TOPO_REGS_HEADER)
	@mkdir -p $(BUILD)
	printf '#include "zvj_topo_regs.h"\nuint16_t zvj_topo_mass_code_c99(double m) { return zvj_topo_mass_code(m); }\n' \
		| $(CC) $(TOPO_REGS_C99_FLAGS) -Isw -x c -c -o $@ -
