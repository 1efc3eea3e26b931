WEIGHT_BUILD_DIR := $(BUILD_DIR)/weight
WEIGHT_UNIT := dv/units/weight
WEIGHT_BUILDS ?= large formal
# the large run takes over 100 CPU seconds, so the evaluation code gets -O1
WEIGHT_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
WEIGHT_SOURCES := rtl/pkg/mv_pkg.sv \
  rtl/if/mv_slot_if.sv rtl/if/mv_cfg_if.sv rtl/if/mv_arrival_if.sv rtl/if/mv_weight_if.sv \
  rtl/if/mv_sched_if.sv rtl/if/mv_group_lookup_if.sv rtl/if/mv_group_cfg_if.sv \
  rtl/if/mv_enq_req_if.sv rtl/if/mv_voq_enq_if.sv rtl/if/mv_refcnt_if.sv rtl/if/mv_stats_if.sv \
  rtl/common/mv_ram_1r1w.sv rtl/common/mv_popcount.sv rtl/top/mv_slot_timer.sv \
  rtl/replicator/mv_group_copy.sv rtl/replicator/mv_group_table.sv rtl/replicator/mv_group_table_checker.sv \
  rtl/replicator/mv_replicator.sv rtl/replicator/mv_replicator_checker.sv \
  rtl/weight/mv_weight_log.sv rtl/weight/mv_weight_decay.sv rtl/weight/mv_weight_lane.sv \
  rtl/weight/mv_weight_gen.sv rtl/weight/mv_weight_checker.sv rtl/weight/mv_weight_lag_checker.sv \
  $(WEIGHT_UNIT)/tb_weight.sv

.PHONY: test-weight weight-models

weight-models: $(foreach build,$(WEIGHT_BUILDS),$(WEIGHT_BUILD_DIR)/$(build)/Vtb_weight)

test-weight: weight-models | coverage-data
	@set -e; for build in $(WEIGHT_BUILDS); do \
	  echo "weight $$build"; \
	  $(WEIGHT_BUILD_DIR)/$$build/Vtb_weight +verilator+seed+7 +verilator+rand+reset+2 $(call coverage_file,weight-$$build); \
	done

$(WEIGHT_BUILD_DIR)/%/Vtb_weight: $(WEIGHT_SOURCES) $(WEIGHT_UNIT)/tb_weight_tests.svh \
  $(WEIGHT_UNIT)/tb_weight_review.svh
	@mkdir -p $(WEIGHT_BUILD_DIR)/$*
	@echo "weight $*: build"
	@{ $(VERILATOR) $(COVERAGE_FLAGS) --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    +define+MV_BUILD_$(shell echo $* | tr a-z A-Z) -I$(WEIGHT_UNIT) \
	    --top-module tb_weight -Mdir $(WEIGHT_BUILD_DIR)/$* -o Vtb_weight $(WEIGHT_SOURCES) && \
	  $(MAKE) -C $(WEIGHT_BUILD_DIR)/$* -f Vtb_weight.mk $(MODEL_JOBS) $(WEIGHT_OPT); } \
	  >$(WEIGHT_BUILD_DIR)/$*.build.log 2>&1 || { tail -n 30 $(WEIGHT_BUILD_DIR)/$*.build.log; exit 1; }

TEST_TARGETS += test-weight
