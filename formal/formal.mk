BUILD_DIR ?= build
FORMAL_DIR ?= $(BUILD_DIR)/formal
SBY ?= sby

# unit:task pairs from formal/mv_<unit>.sby
FORMAL_RUNS ?= admission:bmc admission:cover free_list:bmc free_list:cover sched:bmc sched:cover ingress:prove ingress:bmc ingress:cover

.PHONY: formal-proofs

# every run is attempted, and a run whose status is not PASS fails the target
formal-proofs:
	@mkdir -p $(FORMAL_DIR); failed=""; \
	for run in $(FORMAL_RUNS); do \
	  unit=$${run%%:*}; task=$${run##*:}; \
	  start=$$(date +%s); \
	  $(SBY) -f -d $(FORMAL_DIR)/$${unit}_$$task formal/mv_$$unit.sby $$task \
	    > $(FORMAL_DIR)/$${unit}_$$task.log 2>&1; \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$${unit}_$$task/status 2>/dev/null); \
	  echo "formal $$unit $$task: $${status:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	  [ "$$status" = PASS ] || failed="$$failed $$unit:$$task"; \
	done; \
	if [ -n "$$failed" ]; then echo "formal-proofs failed:$$failed"; exit 1; fi; \
	echo "formal-proofs passed"
