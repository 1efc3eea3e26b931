SYNTH_SCRIPT := $(dir $(lastword $(MAKEFILE_LIST)))run_synth.sh
BUILD_DIR ?= build

synth:
	$(SYNTH_SCRIPT) $(BUILD_DIR)/sched
