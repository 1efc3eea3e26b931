ADMISSION_DIR := $(BUILD_DIR)/admission
ADMISSION_BUILDS ?= large formal
ADMISSION_SEEDS ?= 1 2
ADMISSION_SOURCES := \
  rtl/pkg/mv_pkg.sv \
  rtl/common/mv_secded_pkg.sv \
  rtl/if/mv_slot_if.sv \
  rtl/if/mv_cfg_if.sv \
  rtl/if/mv_alloc_if.sv \
  rtl/if/mv_refcnt_if.sv \
  rtl/if/mv_ecc_link_if.sv \
  rtl/if/mv_err_if.sv \
  rtl/if/mv_sched_if.sv \
  rtl/if/mv_stats_if.sv \
  rtl/if/mv_limit_if.sv \
  rtl/common/mv_ram_1r1w.sv \
  rtl/common/mv_secded_enc.sv \
  rtl/common/mv_secded_dec.sv \
  rtl/admission/mv_free_list.sv \
  rtl/admission/mv_refcount.sv \
  rtl/admission/mv_admission_release.sv \
  rtl/admission/mv_admission.sv \
  rtl/admission/mv_admission_checker.sv \
  rtl/admission/mv_free_list_checker.sv \
  rtl/admission/mv_refcount_checker.sv \
  rtl/top/mv_slot_timer.sv \
  dv/units/admission/tb_admission.sv

.PHONY: test-admission admission-models

$(ADMISSION_DIR)/%/tb_admission: $(ADMISSION_SOURCES) rtl/%.f
	@mkdir -p $(@D)
	@echo "admission $*: build"
	@{ $(VERILATOR) $(COVERAGE_FLAGS) --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    +define+$$(grep -o 'MV_BUILD_[A-Z]*' rtl/$*.f) --top-module tb_admission \
	    -Mdir $(@D) -o tb_admission $(ADMISSION_SOURCES) && \
	  $(MAKE) -C $(@D) -f Vtb_admission.mk $(MODEL_JOBS) $(UNIT_OPT); } \
	  > $(ADMISSION_DIR)/$*.build.log 2>&1 || { tail -40 $(ADMISSION_DIR)/$*.build.log; exit 1; }

admission-models: $(foreach build,$(ADMISSION_BUILDS),$(ADMISSION_DIR)/$(build)/tb_admission)

test-admission: admission-models | coverage-data
	@set -e; for build in $(ADMISSION_BUILDS); do \
	  for seed in $(ADMISSION_SEEDS); do \
	    echo "admission $$build: seed $$seed"; \
	    $(ADMISSION_DIR)/$$build/tb_admission +seed=$$seed $(call coverage_file,admission-$$build-$$seed) > $(ADMISSION_DIR)/$$build.$$seed.log 2>&1 \
	      || { tail -40 $(ADMISSION_DIR)/$$build.$$seed.log; exit 1; }; \
	    grep -q '^PASS' $(ADMISSION_DIR)/$$build.$$seed.log \
	      || { tail -40 $(ADMISSION_DIR)/$$build.$$seed.log; exit 1; }; \
	    grep -E 'answers|headroom admits|limit bits|discards' $(ADMISSION_DIR)/$$build.$$seed.log; \
	  done; \
	done

TEST_TARGETS += test-admission
