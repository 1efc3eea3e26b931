TOPDV_DIR ?= $(BUILD_DIR)/topdv
TOPDV_RTL_ROOT ?= .
TOPDV_JOBS ?= 2
TOPDV_TB := $(wildcard dv/tb/*.cpp dv/tb/*.h dv/model/*.cpp dv/model/*.h)
TOPDV_RTL := $(wildcard $(TOPDV_RTL_ROOT)/rtl/*.f $(TOPDV_RTL_ROOT)/rtl/*/*.sv $(TOPDV_RTL_ROOT)/rtl/lint.vlt)
TOPDV_CPP := $(abspath dv/tb/main.cpp dv/tb/harness.cpp dv/tb/scenarios.cpp dv/tb/scenarios_fair.cpp dv/tb/traffic.cpp \
  dv/model/model.cpp dv/model/cell.cpp)
TOPDV_CPP += $(abspath dv/tb/scenarios_flush.cpp dv/tb/scenarios_flow.cpp dv/tb/scenarios_stats.cpp)

# the generated model is tens of megabytes of C++, so compile time is kept low at some cost in speed
TOPDV_VFLAGS := --cc --exe --build --assert --top-module mv_switch \
  -x-assign unique -x-initial unique -fno-inline --build-jobs $(TOPDV_JOBS) \
  -CFLAGS -std=c++17 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-top test-top-large topdv-small topdv-large

topdv-small: $(TOPDV_DIR)/small/Vmv_switch
topdv-large: $(TOPDV_DIR)/large/Vmv_switch

$(TOPDV_DIR)/%/Vmv_switch: $(TOPDV_TB) $(TOPDV_RTL)
	@mkdir -p $(TOPDV_DIR)/$*
	@echo "topdv: building the $* build"
	@$(VERILATOR) $(TOPDV_VFLAGS) -Mdir $(TOPDV_DIR)/$* -o Vmv_switch \
	  -CFLAGS -DMV_BUILD_$(shell echo $* | tr a-z A-Z) \
	  $(TOPDV_RTL_ROOT)/rtl/lint.vlt -F $(TOPDV_RTL_ROOT)/rtl/$*.f $(TOPDV_CPP) \
	  > $(TOPDV_DIR)/$*/verilate.log 2>&1 || { tail -40 $(TOPDV_DIR)/$*/verilate.log; exit 1; }

test-top: $(TOPDV_DIR)/small/Vmv_switch
	python3 dv/run_tests.py --build-dir $(TOPDV_DIR) --jobs $(TOPDV_JOBS) --builds small

# the weighted-share case drains every input from its class limit, which takes about 35 CPU minutes
test-top-large: $(TOPDV_DIR)/large/Vmv_switch
	python3 dv/run_tests.py --build-dir $(TOPDV_DIR) --jobs $(TOPDV_JOBS) --builds large --timeout 5400

TEST_TARGETS += test-top
