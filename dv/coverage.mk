COVERAGE_DIR ?= $(BUILD_DIR)/coverage
COVERAGE_JOBS ?= 2
COVERAGE_MIN ?= 90
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_TARGETS := test-admission test-voq test-weight test-ingress test-egress test-sched test-top
VERILATOR_COVERAGE ?= verilator_coverage

# set only inside the coverage run, where every simulation writes its own data file
COVERAGE_DATA ?=
coverage_file = $(if $(COVERAGE_DATA),+verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat)
sched_coverage = $(if $(COVERAGE_DATA),--coverage $(COVERAGE_DATA)/$(1).dat)

# data files the unit and scheduler runs must leave, named as in their recipes
COVERAGE_EXPECTED = \
  $(foreach build,$(ADMISSION_BUILDS),$(foreach seed,$(ADMISSION_SEEDS),admission-$(build)-$(seed))) \
  $(foreach build,$(VOQ_BUILDS),$(foreach seed,$(VOQ_SEEDS),voq-$(build)-$(seed))) \
  weight-large weight-formal \
  $(foreach build,$(INGRESS_BUILDS),$(foreach seed,$(INGRESS_SEEDS),ingress-$(build)-$(seed))) \
  $(foreach build,$(EGRESS_UNIT_BUILDS),egress-$(build)) \
  sched-large-target \
  $(foreach build,large small,$(foreach test,$(SCHED_TESTS) $(SCHED_KNOWN),sched-$(build)-$(test)))

.PHONY: coverage coverage-report

# The testbenches are built again into their own folder with coverage on and
# run as in make test. A failing run fails the target after the report.
coverage:
	@rm -rf $(COVERAGE_DIR)/data; mkdir -p $(COVERAGE_DIR)/data
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(COVERAGE_JOBS) -O \
	  BUILD_DIR=$(COVERAGE_DIR) COVERAGE_DATA=$(abspath $(COVERAGE_DIR))/data \
	  VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)" $(COVERAGE_TARGETS) \
	  > $(COVERAGE_DIR)/runs.log 2>&1 || status=1; \
	grep -E "^(PASS|FAIL|KNOWN|[0-9]+ passed)|: (PASS|FAIL)|^make.*Error" $(COVERAGE_DIR)/runs.log; \
	if [ $$status -ne 0 ]; then echo "coverage: a test run failed, see $(COVERAGE_DIR)/runs.log"; fi; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	@rm -rf $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotated
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(wildcard $(COVERAGE_DIR)/data/*.dat) \
	  > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }
	@$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	  > /dev/null 2>&1 || echo "coverage: annotation failed, the report stands"
	@python3 dv/coverage/report.py --merged $(COVERAGE_DIR)/merged.dat --data $(COVERAGE_DIR)/data \
	  --expect $(COVERAGE_EXPECTED) --cases dv/tests/cases/top_tests.txt --build small \
	  --exclusions dv/coverage/exclusions.tsv --cover-points dv/coverage/cover_points.tsv \
	  --minimum $(COVERAGE_MIN) --misses $(COVERAGE_DIR)/misses.txt
