EGRESS_UNIT_BUILDS ?= large formal
EGRESS_UNIT_DIR = $(BUILD_DIR)/egress
EGRESS_UNIT_SOURCES = \
  rtl/pkg/mv_pkg.sv \
  $(addprefix rtl/,$(filter if/%,$(shell cat rtl/sources.f))) \
  rtl/common/mv_ram_1r1w.sv \
  rtl/common/mv_fifo.sv \
  $(wildcard rtl/common/mv_fifo_checker.sv) \
  rtl/common/mv_rr_arb.sv \
  rtl/common/mv_popcount.sv \
  rtl/egress/mv_egress_drr.sv \
  rtl/egress/mv_egress_drr_checker.sv \
  rtl/egress/mv_egress.sv \
  rtl/egress/mv_egress_checker.sv \
  rtl/csr/mv_stats_bank.sv \
  rtl/csr/mv_stats.sv \
  rtl/csr/mv_stats_checker.sv \
  rtl/csr/mv_csr.sv \
  rtl/csr/mv_csr_checker.sv \
  rtl/top/mv_slot_timer.sv \
  dv/units/egress/tb_egress.sv \
  dv/units/egress/tb_csr.sv \
  dv/units/egress/tb_egress_units.sv

TEST_TARGETS += test-egress

.PHONY: test-egress egress-models

$(EGRESS_UNIT_DIR)/units-%/tb_egress_units: $(EGRESS_UNIT_SOURCES)
	@mkdir -p $(@D)
	@echo "test-egress $*: build"
	@{ $(VERILATOR) $(COVERAGE_FLAGS) --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    --top-module tb_egress_units -Mdir $(@D) -o tb_egress_units +define+MV_BUILD_$(shell echo $* | tr a-z A-Z) \
	    $(EGRESS_UNIT_SOURCES) && \
	  $(MAKE) -C $(@D) -f Vtb_egress_units.mk $(MODEL_JOBS) $(UNIT_OPT); } \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

egress-models: $(foreach build,$(EGRESS_UNIT_BUILDS),$(EGRESS_UNIT_DIR)/units-$(build)/tb_egress_units)

test-egress: egress-models | coverage-data
	@set -e; for build in $(EGRESS_UNIT_BUILDS); do \
	  dir=$(EGRESS_UNIT_DIR)/units-$$build; \
	  echo "test-egress $$build"; \
	  $$dir/tb_egress_units $(call coverage_file,egress-$$build) > $$dir/run.log 2>&1 || { grep -v '^\[' $$dir/run.log | tail -40; exit 1; }; \
	  grep '^PASS\|^FAIL\|^ERROR' $$dir/run.log; \
	  if grep -q '^FAIL\|^ERROR' $$dir/run.log || ! grep -q '^PASS: egress units' $$dir/run.log; then exit 1; fi; \
	done
