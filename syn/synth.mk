SYNTH_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
BUILD_DIR ?= build
CROSSING_DIR = $(BUILD_DIR)/crossing

.PHONY: synth synth-arb synth-tile synth-xbar synth-egress synth-crossing

# the whole scheduler of the large build, mapped module by module
synth:
	$(SYNTH_DIR)run_synth.sh $(BUILD_DIR)/sched sched

# the 32-way two-stage key arbiter alone, registered on both sides
synth-arb:
	$(SYNTH_DIR)run_synth.sh $(BUILD_DIR)/arb arb

# one input tile of the large build, memories on asap7 macros
synth-tile:
	$(SYNTH_DIR)run_synth.sh $(BUILD_DIR)/tile tile

synth-xbar:
	$(SYNTH_DIR)run_synth.sh $(BUILD_DIR)/xbar xbar

synth-egress:
	$(SYNTH_DIR)run_synth.sh $(BUILD_DIR)/egress egress

# the scheduler and tile netlists of synth and synth-tile timed against each
# other: the tile's outputs are registered, so its budget comes first, and the
# scheduler, timed with it, gives the arrivals that the tile is timed with
SCHED_TO_TILE = match_valid match_out commit_valid commit_bitmap
TILE_TO_SCHED = voq_len voq_key ext_cand fenced

synth-crossing:
	mkdir -p $(CROSSING_DIR)
	MV_BUDGET_FILE=$(abspath $(CROSSING_DIR))/from_tile.sdc \
	  MV_BUDGET_PORTS="$(TILE_TO_SCHED) $(SCHED_TO_TILE)" \
	  $(SYNTH_DIR)run_sta.sh $(BUILD_DIR)/tile tile budget
	MV_BUDGET_FILE=$(abspath $(CROSSING_DIR))/from_sched.sdc \
	  MV_BUDGET_PORTS="$(SCHED_TO_TILE) $(TILE_TO_SCHED)" \
	  $(SYNTH_DIR)run_sta.sh $(BUILD_DIR)/sched sched crossing $(CROSSING_DIR)/from_tile.sdc
	$(SYNTH_DIR)run_sta.sh $(BUILD_DIR)/tile tile crossing $(CROSSING_DIR)/from_sched.sdc
