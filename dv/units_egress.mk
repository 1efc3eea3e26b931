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

.PHONY: test-egress
test-egress:
	@set -e; for build in $(EGRESS_UNIT_BUILDS); do \
	  dir=$(EGRESS_UNIT_DIR)/units-$$build; \
	  define=MV_BUILD_$$(echo $$build | tr a-z A-Z); \
	  rm -rf $$dir; mkdir -p $$dir; \
	  echo "test-egress $$build"; \
	  $(VERILATOR) --binary --assert -Wno-fatal -Wno-lint -Wno-style \
	    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	    --top-module tb_egress_units -Mdir $$dir -o tb_egress_units +define+$$define \
	    $(EGRESS_UNIT_SOURCES) > $$dir/build.log 2>&1 || { tail -40 $$dir/build.log; exit 1; }; \
	  $$dir/tb_egress_units $(call coverage_file,egress-$$build) > $$dir/run.log 2>&1 || { grep -v '^\[' $$dir/run.log | tail -40; exit 1; }; \
	  grep '^PASS\|^FAIL\|^ERROR' $$dir/run.log; \
	  if grep -q '^FAIL\|^ERROR' $$dir/run.log || ! grep -q '^PASS: egress units' $$dir/run.log; then exit 1; fi; \
	done
