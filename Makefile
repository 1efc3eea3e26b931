BUILDS ?= large small formal
# Yosys did not finish reading the large build in ten minutes, so make elab leaves it out
ELAB_BUILDS ?= small formal
BUILD_DIR ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
# case runners and mutant copies each take half the cores, and at least two
HALF_JOBS := $(shell n=$$(nproc); echo $$(( n / 2 > 2 ? n / 2 : 2 )))

.PHONY: all lint elab test coverage formal mutants synth pnr clean

all: lint test elab

lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint $$build: verilator"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -F rtl/$$build.f --top-module mv_switch; \
	  echo "lint $$build: slang"; \
	  $(SLANG) -q -F rtl/$$build.f --top mv_switch; \
	done

elab:
	@set -e; mkdir -p $(BUILD_DIR)/elab; for build in $(ELAB_BUILDS); do \
	  echo "elab $$build"; \
	  MV_BUILD=$$build $(YOSYS) -q -l $(BUILD_DIR)/elab/$$build.log -c syn/elab.tcl; \
	done

include $(wildcard dv/*.mk)
include syn/synth.mk
include formal/formal.mk

# The small top-level cases are the longest chain of the run, so their model is
# built first on every job. The other targets then share the jobs with the
# cases, and the longest of them start first.
TEST_FIRST := test-top test-top-large-short test-sched test-weight
TEST_ORDER := $(foreach target,$(TEST_FIRST),$(filter $(target),$(TEST_TARGETS))) \
  $(filter-out $(TEST_FIRST),$(TEST_TARGETS))
test:
	@rm -rf $(COVERAGE_DATA); mkdir -p $(COVERAGE_DATA)
	$(if $(filter test-top,$(TEST_TARGETS)),@$(MAKE) --no-print-directory $(TOPDV_DIR)/small/Vmv_switch)
	@$(MAKE) --no-print-directory $(TEST_ORDER)

# deliberate one-line faults, each applied to a copy of the repository
MUTANT_UNITS ?= ingress admission replicator voq weight sched xbar egress csr
MUTANT_JOBS ?= $(HALF_JOBS)
# Where make test runs in the same make, the mutants wait for it, so that the
# copies find every unmutated object in ccache.
mutants: $(filter test,$(MAKECMDGOALS))
	+python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

formal: formal-proofs

include syn/pnr.mk

clean:
	rm -rf $(BUILD_DIR)

# the value of a variable, for the scripts under dv/
print-%:
	@echo '$($*)'
