BUILDS ?= large small formal
# Yosys did not finish reading the large build in ten minutes, so make elab leaves it out
ELAB_BUILDS ?= small formal
BUILD_DIR ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
# case runners and mutant copies each take half the cores, and at least two
HALF_JOBS := $(shell n=$$(nproc); echo $$(( n / 2 > 2 ? n / 2 : 2 )))

LINT_TARGETS := $(addprefix lint-,$(BUILDS))

# Verilator takes about 7 GB for the large build, so on a shared machine its
# lint and its model wait up to half an hour for that much free memory.
LARGE_MEMORY_KB ?= 8000000
wait_for_memory = for attempt in $$(seq 180); do \
  [ $$(awk '/^MemAvailable/ {print $$2}' /proc/meminfo) -ge $(LARGE_MEMORY_KB) ] && break; \
  [ $$attempt -eq 1 ] && echo "$@: waiting for $(LARGE_MEMORY_KB) kB of free memory"; sleep 10; done

.PHONY: all lint $(LINT_TARGETS) elab test coverage formal mutants synth pnr clean

all: lint test elab

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	@echo "lint $*: verilator"
	@$(if $(filter large,$*),$(wait_for_memory);) $(VERILATOR) --lint-only -Wall rtl/lint.vlt -F rtl/$*.f --top-module mv_switch
	@echo "lint $*: slang"
	@$(SLANG) -q -F rtl/$*.f --top mv_switch

elab:
	@set -e; mkdir -p $(BUILD_DIR)/elab; for build in $(ELAB_BUILDS); do \
	  echo "elab $$build"; \
	  MV_BUILD=$$build $(YOSYS) -q -l $(BUILD_DIR)/elab/$$build.log -c syn/elab.tcl; \
	done

include $(wildcard dv/*.mk)
include syn/synth.mk
include formal/formal.mk

# The small top-level cases are the longest chain of the run, so they come
# first, then the large model and the longest benches. Every test target is a
# prerequisite of this make, so that one job server shares the jobs among all
# the targets of the run.
TEST_FIRST := test-top test-top-large-short test-sched test-weight
TEST_ORDER := $(foreach target,$(TEST_FIRST),$(filter $(target),$(TEST_TARGETS))) \
  $(filter-out $(TEST_FIRST),$(TEST_TARGETS))
test: $(TEST_ORDER)

# Make starts jobs in the order in which it walks the goals and walks again
# only once every runnable target of a walk has started, so the small
# top-level cases would wait for every other model and for formal. Where make
# test runs, every target that the walk reaches after the cases therefore
# waits for the small model, and for the large lint where lint runs, and the
# coverage data folder is made before the small model so that nothing holds
# the walk ahead of the cases.
SMALL_MODEL := $(if $(filter test coverage,$(MAKECMDGOALS)),$(if $(filter test-top,$(TEST_TARGETS)),$(TOPDV_DIR)/small/Vmv_switch))
FIRST_JOBS := $(if $(SMALL_MODEL),$(SMALL_MODEL) $(if $(filter lint,$(MAKECMDGOALS)),$(filter lint-large,$(LINT_TARGETS))))
ifneq ($(SMALL_MODEL),)
$(SMALL_MODEL): | coverage-data
$(TOPDV_DIR)/large/Vmv_switch \
  $(foreach build,$(sort $(SCHED_BUILDS) $(SCHED_TARGET)),$(SCHED_BUILD)/$(build)/Vsched) \
  $(foreach build,$(ADMISSION_BUILDS),$(ADMISSION_DIR)/$(build)/tb_admission) \
  $(foreach build,$(EGRESS_UNIT_BUILDS),$(EGRESS_UNIT_DIR)/units-$(build)/tb_egress_units) \
  $(foreach build,$(INGRESS_BUILDS),$(INGRESS_DIR)/$(build)/Vmv_ingress_tb) \
  $(foreach build,$(VOQ_BUILDS),$(VOQ_DIR)/$(build)/Vmv_voq_tb) \
  $(foreach build,$(WEIGHT_BUILDS),$(WEIGHT_BUILD_DIR)/$(build)/Vtb_weight) \
  sched-venv elab formal-proofs: | $(FIRST_JOBS)
endif

# The lint of the large build and the large model need about 7 GB each in
# Verilator, so the model waits for the lint where both run.
$(TOPDV_DIR)/large/Vmv_switch: | $(if $(filter lint,$(MAKECMDGOALS)),$(filter lint-large,$(LINT_TARGETS)))

# deliberate one-line faults, each applied to a copy of the repository
MUTANT_UNITS ?= ingress admission replicator voq weight sched xbar egress csr
MUTANT_JOBS ?= $(HALF_JOBS)
# Where make test runs in the same make, the mutants start once the unit and
# scheduler models are built, so that the copies find every unmutated object
# in ccache.
MUTANT_MODELS := admission-models egress-models ingress-models voq-models weight-models sched-build
mutants: $(if $(filter test coverage,$(MAKECMDGOALS)),$(MUTANT_MODELS))
	+python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

formal: formal-proofs

include syn/pnr.mk

clean:
	rm -rf $(BUILD_DIR)

# the value of a variable, for the scripts under dv/
print-%:
	@echo '$($*)'
