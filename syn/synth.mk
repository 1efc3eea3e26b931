SYNTH_SCRIPT := $(dir $(lastword $(MAKEFILE_LIST)))run_synth.sh
BUILD_DIR ?= build

synth:
	$(SYNTH_SCRIPT) $(BUILD_DIR)/sched

# the 32-way two-stage key arbiter alone, registered on both sides
synth-arb:
	$(SYNTH_SCRIPT) $(BUILD_DIR)/arb arb
