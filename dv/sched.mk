SCHED_BUILD := $(BUILD_DIR)/scheddv
SCHED_SEED ?= 1
SCHED_MATRICES ?= 10000
MV_VENV ?= $${TMPDIR:-/tmp}/mv-venv
SCHED_TESTS := live held scarce queue one_cell len_pend credit extension fence disable share share_tie \
  age_claim age_accept age_extend second_bind
# equal shares with 64 busy queues in a lane, the longest key lag (doc/verification_scheduler.rst)
SCHED_TESTS += share_lag
# a listed test runs after the others and must pass or fail with exactly the errors its entry expects
SCHED_KNOWN := $(filter $(SCHED_TESTS),$(shell sed 's/ .*//' dv/known_issues.txt))
SCHED_TESTS := $(filter-out $(SCHED_KNOWN),$(SCHED_TESTS))
SCHED_BUILDS ?= large small
# the matching-ratio run on 10,000 matrices of the large build, off with SCHED_TARGET=
SCHED_TARGET ?= large
SCHED_VERILATOR_FLAGS := --cc --exe --output-groups 8 --assert -Wno-fatal \
  --x-assign unique --x-initial unique --top-module mv_sched_tb_top \
  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/sched"
SCHED_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
SCHED_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv dv/sched/*.sv dv/sched/*.cpp dv/sched/*.h)

TEST_TARGETS += test-sched

.PHONY: test-sched sched-venv sched-build

sched-venv:
	@test -x "$(MV_VENV)/bin/python" || python3 -m venv "$(MV_VENV)"
	@"$(MV_VENV)/bin/python" -c "import scipy.optimize, numpy" 2>/dev/null || \
	  "$(MV_VENV)/bin/python" -m pip install --quiet scipy numpy
	@"$(MV_VENV)/bin/python" -c "import scipy.optimize, numpy"

# the large build compiles to over 20 MB of C++, so it gets -O1
sched-build: $(foreach build,$(SCHED_BUILDS) $(SCHED_TARGET),$(SCHED_BUILD)/$(build)/Vsched)

$(SCHED_BUILD)/%/Vsched: $(SCHED_SOURCES)
	@mkdir -p $(@D)
	@{ $(VERILATOR) $(COVERAGE_FLAGS) $(SCHED_VERILATOR_FLAGS) -Mdir $(@D) -o Vsched \
	    -F rtl/$*.f $(CURDIR)/dv/sched/mv_sched_tb_top.sv \
	    $(CURDIR)/dv/sched/scheduler_tb.cpp $(CURDIR)/dv/sched/scheduler_model.cpp && \
	  $(MAKE) -C $(@D) -f Vmv_sched_tb_top.mk $(MODEL_JOBS) $(SCHED_OPT); } \
	  > $(SCHED_BUILD)/$*.build.log 2>&1 || \
	  { tail -n 30 $(SCHED_BUILD)/$*.build.log; echo "FAIL test-sched: $* build"; exit 1; }

# the target run goes beside the other tests
test-sched: sched-venv sched-build | coverage-data
	@rm -f $(SCHED_BUILD)/mismatches.log
	@run() { build=$$1; shift; test=$$1; shift; \
	  $(SCHED_BUILD)/$$build/Vsched --test $$test --seed $(SCHED_SEED) \
	    --report $(SCHED_BUILD)/mismatches.log $(call sched_coverage,sched-$$build-$$test) "$$@" > $(SCHED_BUILD)/$$build/$$test.log 2>&1; \
	  local result=$$?; grep -E "^(PASS|FAIL)" $(SCHED_BUILD)/$$build/$$test.log | sed "s/^/$$build: /" | head -n 6; \
	  return $$result; }; \
	target() { status=0; [ -n "$(SCHED_TARGET)" ] || return 0; \
	  run $(SCHED_TARGET) target --matrices $(SCHED_MATRICES) --matrix-file $(SCHED_BUILD)/$(SCHED_TARGET)/matrices.bin || status=1; \
	  "$(MV_VENV)/bin/python" dv/sched/matching_ratio.py $(SCHED_BUILD)/$(SCHED_TARGET)/matrices.bin || status=1; \
	  return $$status; }; \
	others() { status=0; for build in $(SCHED_BUILDS); do for test in $(SCHED_TESTS); do \
	  run $$build $$test || status=1; done; done; return $$status; }; \
	known() { local status=0; for build in $(SCHED_BUILDS); do for test in $(SCHED_KNOWN); do \
	  run $$build $$test; python3 dv/known.py --label "$$build: " $$test $$? $(SCHED_BUILD)/$$build/$$test.log || status=1; \
	  done; done; return $$status; }; \
	target & target_pid=$$!; others & others_pid=$$!; status=0; \
	wait $$target_pid || status=1; wait $$others_pid || status=1; known || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL test-sched"; exit 1; fi; echo "PASS test-sched"
