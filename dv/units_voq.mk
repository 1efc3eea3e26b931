VOQ_DIR := $(BUILD_DIR)/voq
VOQ_BUILDS ?= small large
VOQ_SEEDS ?= 1 2
VOQ_SLOTS ?= 3000
VOQ_SOURCES := $(shell cat dv/units/voq/sources.f)

.PHONY: test-voq voq-models

# loops stay rolled to keep the large build's compile short
$(VOQ_DIR)/%/Vmv_voq_tb: $(VOQ_SOURCES) dv/units/voq/sources.f
	@mkdir -p $(VOQ_DIR)/$*
	@echo "voq $*: build"
	@{ $(VERILATOR) $(COVERAGE_FLAGS) --cc --exe --main --timing --assert --unroll-count 1 -Wno-fatal -Wno-lint -Wno-style \
	    +define+MV_BUILD_$(if $(filter large,$*),LARGE,$(if $(filter formal,$*),FORMAL,SMALL)) \
	    --top-module mv_voq_tb -Mdir $(VOQ_DIR)/$* -o Vmv_voq_tb -f dv/units/voq/sources.f && \
	  $(MAKE) -C $(VOQ_DIR)/$* -f Vmv_voq_tb.mk $(MODEL_JOBS) $(UNIT_OPT); } \
	  >$(VOQ_DIR)/$*.build.log 2>&1 || { tail -n 30 $(VOQ_DIR)/$*.build.log; exit 1; }

voq-models: $(foreach build,$(VOQ_BUILDS),$(VOQ_DIR)/$(build)/Vmv_voq_tb)

test-voq: voq-models | coverage-data
	@set -e; for build in $(VOQ_BUILDS); do for seed in $(VOQ_SEEDS); do \
	  echo "voq $$build seed $$seed"; \
	  $(VOQ_DIR)/$$build/Vmv_voq_tb +seed=$$seed +slots=$(VOQ_SLOTS) $(call coverage_file,voq-$$build-$$seed) >$(VOQ_DIR)/$$build.seed$$seed.log 2>&1 \
	    || { tail -n 30 $(VOQ_DIR)/$$build.seed$$seed.log; exit 1; }; \
	  grep -E "^(binds|same-slot|flushes|marks|mark rate|mark cases|PASS)" $(VOQ_DIR)/$$build.seed$$seed.log; \
	done; done

TEST_TARGETS += test-voq
