COVERAGE_DIR ?= $(BUILD_DIR)/coverage
COVERAGE_DATA ?= $(abspath $(COVERAGE_DIR))/data
COVERAGE_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# Every model of make test except the large top level is built with these
# counters, and every run leaves its own data file. COVERAGE_FLAGS= builds
# without them, and make coverage-report then fails on the missing data.
COVERAGE_FLAGS ?= --coverage-line --coverage-user
coverage_file = $(if $(COVERAGE_FLAGS),+verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat)
sched_coverage = $(if $(COVERAGE_FLAGS),--coverage $(COVERAGE_DATA)/$(1).dat)
top_coverage = $(if $(COVERAGE_FLAGS),--coverage-dir $(COVERAGE_DATA))

# data files the unit and scheduler runs must leave, named as in their recipes
COVERAGE_EXPECTED = \
  $(foreach build,$(ADMISSION_BUILDS),$(foreach seed,$(ADMISSION_SEEDS),admission-$(build)-$(seed))) \
  $(foreach build,$(VOQ_BUILDS),$(foreach seed,$(VOQ_SEEDS),voq-$(build)-$(seed))) \
  $(foreach build,$(WEIGHT_BUILDS),weight-$(build)) \
  $(foreach build,$(INGRESS_BUILDS),$(foreach seed,$(INGRESS_SEEDS),ingress-$(build)-$(seed))) \
  $(foreach build,$(EGRESS_UNIT_BUILDS),egress-$(build)) \
  sched-large-target \
  $(foreach build,$(SCHED_BUILDS),$(foreach test,$(SCHED_TESTS) $(SCHED_KNOWN),sched-$(build)-$(test)))

.PHONY: coverage coverage-report coverage-data

# make test starts from empty data, and every run of a test target waits for this
coverage-data:
	@$(if $(filter test coverage,$(MAKECMDGOALS)),rm -rf $(COVERAGE_DATA);) mkdir -p $(COVERAGE_DATA)

# the report reads the data of the make test run in the same make
coverage: test
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@rm -rf $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotated
	@test -d $(COVERAGE_DATA) || { echo "FAIL coverage: no data in $(COVERAGE_DATA), run make test first"; exit 1; }
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(wildcard $(COVERAGE_DATA)/*.dat) \
	  > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }
	@$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	  > /dev/null 2>&1 || echo "coverage: annotation failed, the report stands"
	@python3 dv/coverage/report.py --merged $(COVERAGE_DIR)/merged.dat --data $(COVERAGE_DATA) \
	  --expect $(COVERAGE_EXPECTED) --cases dv/tests/cases/top_tests.txt --build small \
	  --exclusions dv/coverage/exclusions.tsv --cover-points dv/coverage/cover_points.tsv \
	  --minimum $(COVERAGE_MIN) --misses $(COVERAGE_DIR)/misses.txt
