# SETTINGS
# zvj_topo is measured on its own, with its own file list, exclusions and
# cover points, so the zvj figures do not change.
TOPO_COV_DIR ?= build/coverage_topo
TOPO_COV_TIMEOUT ?= 600
TOPO_COV_SMALL := N_JETS=4 N_EGS=2 N_TAUS=2 N_ALGO=4 N_ETA=32
TOPO_COV_RTL := $(shell sed -e 's/\#.*//' rtl/zvj_topo.f)
TOPO_COV_SIM_SRCS := $(wildcard dv/topo/topo_*.cpp) dv/model/zvj_model.cpp dv/model/zvj_gen.cpp
TOPO_COV_DEPS := $(TOPO_COV_RTL) rtl/zvj_topo.f $(COV_SRC)/topo_cover.sv $(COV_SRC)/zvj_cover_dump.cpp \
  $(COV_SRC)/coverage.mk $(COV_SRC)/topo_coverage.mk $(TOPO_COV_SIM_SRCS) $(wildcard dv/topo/*.h dv/model/*.h)
TOPO_COV_FLAGS := -CFLAGS -I$(CURDIR)/dv/topo -CFLAGS -I$(CURDIR)/dv/model

# BINARIES

# topo_cov_build: binary, parameters of the reduced build or none
define topo_cov_build
	@mkdir -p $(TOPO_COV_DIR)/obj/$(notdir $(1))
	$(COV_VERILATOR) --top-module zvj_topo --Mdir $(TOPO_COV_DIR)/obj/$(notdir $(1)) -o $(abspath $(1)) \
	  $(addprefix -G,$(2)) $(addprefix -CFLAGS -DTOPO_,$(2)) $(TOPO_COV_FLAGS) \
	  -f rtl/zvj_topo.f $(COV_SRC)/topo_cover.sv \
	  $(abspath $(TOPO_COV_SIM_SRCS) $(COV_SRC)/zvj_cover_dump.cpp) \
	  > $(TOPO_COV_DIR)/obj/$(notdir $(1))/build.log 2>&1 \
	  || { tail -n 40 $(TOPO_COV_DIR)/obj/$(notdir $(1))/build.log; exit 1; }
endef

TOPO_COV_BINS := $(TOPO_COV_DIR)/zvj_topo_sim $(TOPO_COV_DIR)/zvj_topo_sim_small

.PHONY: topo-coverage topo-coverage-build

topo-coverage-build: $(TOPO_COV_BINS)

$(TOPO_COV_DIR)/zvj_topo_sim: $(TOPO_COV_DEPS)
	$(call topo_cov_build,$@,)

$(TOPO_COV_DIR)/zvj_topo_sim_small: $(TOPO_COV_DEPS)
	$(call topo_cov_build,$@,$(TOPO_COV_SMALL))

# RUNS AND REPORT

topo-coverage: $(TOPO_COV_BINS)
	@status=0; \
	export COV_DIR=$(TOPO_COV_DIR) COV_TIMEOUT=$(TOPO_COV_TIMEOUT); \
	bash $(COV_SRC)/run.sh topo || status=1; \
	COV_FILELIST=rtl/zvj_topo.f COV_EXCLUSIONS=$(COV_SRC)/topo_exclusions.txt \
	  COV_POINTS=$(COV_SRC)/topo_cover_points.txt bash $(COV_SRC)/report.sh || status=1; \
	exit $$status
