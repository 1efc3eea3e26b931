TOPDV_DIR ?= $(BUILD_DIR)/topdv
TOPDV_RTL_ROOT ?= .
TOPDV_JOBS ?= $(HALF_JOBS)
TOPDV_TB := $(wildcard dv/tb/*.cpp dv/tb/*.h dv/tb/*.vlt dv/model/*.cpp dv/model/*.h)
TOPDV_RTL := $(wildcard $(TOPDV_RTL_ROOT)/rtl/*.f $(TOPDV_RTL_ROOT)/rtl/*/*.sv $(TOPDV_RTL_ROOT)/rtl/lint.vlt)
TOPDV_CPP := $(abspath dv/tb/main.cpp dv/tb/harness.cpp dv/tb/scenarios.cpp dv/tb/scenarios_fair.cpp dv/tb/traffic.cpp \
  dv/model/model.cpp dv/model/ecc.cpp dv/model/egress.cpp \
  dv/model/cell.cpp dv/model/mark.cpp)
TOPDV_CPP += $(abspath dv/tb/scenarios_flush.cpp dv/tb/scenarios_flow.cpp dv/tb/scenarios_stats.cpp)
TOPDV_CPP += $(abspath dv/tb/scenarios_errors.cpp)
TOPDV_CPP += $(abspath dv/tb/scenarios_sched.cpp dv/tb/scenarios_regs.cpp dv/tb/scenarios_mark.cpp)
TOPDV_CPP += $(abspath dv/tb/scenarios_load.cpp)

# The large model has no coverage counters, because its compile is the longest
# of the run and its one case in make test adds little to the figures.
# The input tile is verilated once as a hierarchical block (dv/tb/hier.vlt) and
# shared by every input. Verilation runs first on its own because the generated
# makefile verilates the block twice at once when it is given more than one job.
TOPDV_GROUPS ?= 4
TOPDV_VFLAGS := --cc --exe --assert --top-module mv_switch --hierarchical \
  -x-assign unique -x-initial unique --output-groups $(TOPDV_GROUPS) -CFLAGS -std=c++17
TOPDV_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

.PHONY: test-top test-top-long test-top-large test-top-large-short topdv-small topdv-large

topdv-small: $(TOPDV_DIR)/small/Vmv_switch
topdv-large: $(TOPDV_DIR)/large/Vmv_switch

$(TOPDV_DIR)/%/Vmv_switch: $(TOPDV_TB) $(TOPDV_RTL)
	@mkdir -p $(TOPDV_DIR)/$*
	@echo "topdv: building the $* build"
	@$(if $(filter large,$*),$(wait_for_memory))
	@{ $(VERILATOR) $(TOPDV_VFLAGS) $(if $(filter small,$*),$(COVERAGE_FLAGS)) -Mdir $(TOPDV_DIR)/$* -o Vmv_switch \
	  -CFLAGS -DMV_BUILD_$(shell echo $* | tr a-z A-Z) \
	  $(TOPDV_RTL_ROOT)/rtl/lint.vlt dv/tb/hier.vlt -F $(TOPDV_RTL_ROOT)/rtl/$*.f $(TOPDV_CPP) && \
	  $(MAKE) -C $(TOPDV_DIR)/$* -f Vmv_switch_hier.mk $(if $(filter -j%,$(MAKEFLAGS)),,-j $(TOPDV_JOBS)) $(TOPDV_OPT) hier_build; } \
	  > $(TOPDV_DIR)/$*/verilate.log 2>&1 || { tail -40 $(TOPDV_DIR)/$*/verilate.log; exit 1; }

# The longest case takes about 300 CPU seconds with the counters, and on a
# loaded machine up to twice that in wall time, near the runner's default limit.
test-top: $(TOPDV_DIR)/small/Vmv_switch | coverage-data
	python3 dv/run_tests.py --build-dir $(TOPDV_DIR) --jobs $(TOPDV_JOBS) --builds small --timeout 3600 --skip-tag long $(top_coverage)

# small cases tagged @long, each several CPU minutes, which make test leaves out
test-top-long: $(TOPDV_DIR)/small/Vmv_switch
	python3 dv/run_tests.py --build-dir $(TOPDV_DIR) --jobs $(TOPDV_JOBS) --builds small --tag long --timeout 3600

# the weighted-share cases run 32,500 slots, about 25 CPU minutes each, and a loaded machine doubles the wall time
test-top-large: $(TOPDV_DIR)/large/Vmv_switch
	python3 dv/run_tests.py --build-dir $(TOPDV_DIR) --jobs $(TOPDV_JOBS) --builds large --timeout 5400

# the large-build cases tagged @test, which make test runs
test-top-large-short: $(TOPDV_DIR)/large/Vmv_switch
	python3 dv/run_tests.py --build-dir $(TOPDV_DIR) --jobs $(TOPDV_JOBS) --builds large --tag test

TEST_TARGETS += test-top test-top-large-short
