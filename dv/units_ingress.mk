INGRESS_DIR := $(BUILD_DIR)/ingress
INGRESS_BUILDS ?= small large formal
INGRESS_SEEDS ?= 1 2
INGRESS_CELLS ?= 2000
INGRESS_SOURCES := $(shell cat dv/units/ingress/sources.f)
# the runs take seconds, so the compile decides
INGRESS_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: test-ingress ingress-models

$(INGRESS_DIR)/%/Vmv_ingress_tb: $(INGRESS_SOURCES) dv/units/ingress/sources.f
	@mkdir -p $(INGRESS_DIR)/$*
	@echo "ingress $*: build"
	@{ $(VERILATOR) $(COVERAGE_FLAGS) --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    +define+MV_BUILD_$(if $(filter large,$*),LARGE,$(if $(filter formal,$*),FORMAL,SMALL)) \
	    --top-module mv_ingress_tb -Mdir $(INGRESS_DIR)/$* -o Vmv_ingress_tb \
	    --output-split 30000 -f dv/units/ingress/sources.f && \
	  $(MAKE) -C $(INGRESS_DIR)/$* -f Vmv_ingress_tb.mk $(MODEL_JOBS) $(INGRESS_OPT); } \
	  >$(INGRESS_DIR)/$*.build.log 2>&1 || { tail -n 30 $(INGRESS_DIR)/$*.build.log; exit 1; }

ingress-models: $(foreach build,$(INGRESS_BUILDS),$(INGRESS_DIR)/$(build)/Vmv_ingress_tb)

test-ingress: ingress-models | coverage-data
	@set -e; for build in $(INGRESS_BUILDS); do for seed in $(INGRESS_SEEDS); do \
	  log=$(INGRESS_DIR)/$$build.seed$$seed.log; \
	  $(INGRESS_DIR)/$$build/Vmv_ingress_tb +seed=$$seed +cells=$(INGRESS_CELLS) $(call coverage_file,ingress-$$build-$$seed) >$$log 2>&1 \
	    || { tail -n 30 $$log; echo "FAIL test-ingress $$build seed $$seed"; exit 1; }; \
	  grep -q "^PASS ingress" $$log || { tail -n 30 $$log; echo "FAIL test-ingress $$build seed $$seed"; exit 1; }; \
	  echo "ingress $$build seed $$seed: $$(grep -E '^cells' $$log)"; \
	done; done

TEST_TARGETS += test-ingress
