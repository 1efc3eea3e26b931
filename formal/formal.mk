BUILD_DIR ?= build
FORMAL_DIR ?= $(BUILD_DIR)/formal
SBY ?= sby
FORMAL_JOBS ?= 2

# unit:task pairs from formal/mv_<unit>.sby, longest first
FORMAL_RUNS ?= voq:bmc sched:cover free_list:prove voq:cover admission:cover refcount:prove \
  weight:prove_small weight:prove_large weight:prove sched:prove ingress:prove ingress:cover \
  refcount:cover free_list:cover
FORMAL_DEEP_RUNS ?= admission:bmc voq:deep free_list:bmc refcount:bmc sched:bmc ingress:bmc

# make target names cannot hold a colon, so a run unit:task is the target formal-run-unit.task
formal_targets = $(addprefix formal-run-,$(subst :,.,$(1)))

FORMAL_TARGETS := $(call formal_targets,$(sort $(FORMAL_RUNS) $(FORMAL_DEEP_RUNS)))

.PHONY: formal-proofs formal-deep $(FORMAL_TARGETS)

# every run is attempted, FORMAL_JOBS at a time, and a run whose status is not PASS fails the target
define formal_runs
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(call formal_targets,$(1))
	@failed=""; \
	for run in $(1); do \
	  unit=$${run%%:*}; task=$${run##*:}; \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$${unit}_$$task/status 2>/dev/null); \
	  [ "$$status" = PASS ] || failed="$$failed $$unit:$$task"; \
	done; \
	if [ -n "$$failed" ]; then echo "$@ failed:$$failed"; exit 1; fi; \
	echo "$@ passed"
endef

# a run removes its old results first, so a run that cannot start leaves no status behind
$(FORMAL_TARGETS): formal-run-%:
	@run=$*; unit=$${run%%.*}; task=$${run##*.}; \
	rm -rf $(FORMAL_DIR)/$${unit}_$$task; \
	start=$$(date +%s); \
	$(SBY) -f -d $(FORMAL_DIR)/$${unit}_$$task formal/mv_$$unit.sby $$task \
	  > $(FORMAL_DIR)/$${unit}_$$task.log 2>&1; \
	status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$${unit}_$$task/status 2>/dev/null); \
	echo "formal $$unit $$task: $${status:-ERROR} in $$(( $$(date +%s) - start )) s"

formal-proofs:
	$(call formal_runs,$(FORMAL_RUNS))

formal-deep:
	$(call formal_runs,$(FORMAL_DEEP_RUNS))
