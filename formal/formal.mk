BUILD_DIR ?= build
FORMAL_DIR ?= $(BUILD_DIR)/formal
SBY ?= sby

# unit:task pairs from formal/mv_<unit>.sby
FORMAL_RUNS ?= free_list:prove refcount:prove sched:prove ingress:prove voq:bmc \
  admission:cover free_list:cover refcount:cover sched:cover ingress:cover voq:cover
FORMAL_DEEP_RUNS ?= admission:bmc voq:deep free_list:bmc refcount:bmc sched:bmc ingress:bmc

.PHONY: formal-proofs formal-deep

# every run is attempted, and a run whose status is not PASS fails the target
define formal_runs
	@mkdir -p $(FORMAL_DIR); failed=""; \
	for run in $(1); do \
	  unit=$${run%%:*}; task=$${run##*:}; \
	  start=$$(date +%s); \
	  $(SBY) -f -d $(FORMAL_DIR)/$${unit}_$$task formal/mv_$$unit.sby $$task \
	    > $(FORMAL_DIR)/$${unit}_$$task.log 2>&1; \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$${unit}_$$task/status 2>/dev/null); \
	  echo "formal $$unit $$task: $${status:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	  [ "$$status" = PASS ] || failed="$$failed $$unit:$$task"; \
	done; \
	if [ -n "$$failed" ]; then echo "$@ failed:$$failed"; exit 1; fi; \
	echo "$@ passed"
endef

formal-proofs:
	$(call formal_runs,$(FORMAL_RUNS))

formal-deep:
	$(call formal_runs,$(FORMAL_DEEP_RUNS))
