SYNTH_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
BUILD_DIR ?= build
CROSSING_DIR = $(BUILD_DIR)/crossing

.PHONY: synth synth-arb synth-tile synth-xbar synth-egress synth-group synth-crossing synth-ram-check

# the whole scheduler of the large build, mapped module by module, with the
# worst endpoint of each pipeline register group
SCHED_GROUPS = \
	grant_stage1 *u_grant/*group_q* \
	grant_stage2 *u_grant/*win_* \
	accept_stage1 *u_accept/*group_q* \
	accept_stage2 *u_accept/*win_* \
	engine_state *u_engine/* \
	step *u_scheduler/step* \
	pointers *u_scheduler/*_pointer* \
	reservations *u_reserve/pend* \
	credits *u_reserve/credit* \
	match *u_scheduler/match* \
	committed *u_scheduler/committed* \
	extension_candidates *u_scheduler/ext_cand_q*

synth:
	MV_ENDPOINT_GROUPS='$(SCHED_GROUPS)' $(SYNTH_DIR)run_synth.sh $(BUILD_DIR)/sched sched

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

# the multicast group table of the large build, every copy on asap7 macros
synth-group:
	$(SYNTH_DIR)run_synth.sh $(BUILD_DIR)/group group

# the scheduler and tile netlists of synth and synth-tile timed against each
# other: the tile's outputs are registered, so its budget comes first, and the
# scheduler, timed with it, gives the arrivals that the tile is timed with
SCHED_TO_TILE = match_valid match_out commit_valid commit_bitmap
TILE_TO_SCHED = voq_len voq_key ext_cand fenced

synth-crossing:
	mkdir -p $(CROSSING_DIR)
	MV_PORT_PATHS_ONLY=1 MV_BUDGET_FILE=$(abspath $(CROSSING_DIR))/from_tile.sdc \
	  MV_BUDGET_PORTS="$(TILE_TO_SCHED) $(SCHED_TO_TILE)" \
	  $(SYNTH_DIR)run_sta.sh $(BUILD_DIR)/tile tile budget
	MV_PORT_PATHS_ONLY=1 MV_BUDGET_FILE=$(abspath $(CROSSING_DIR))/from_sched.sdc \
	  MV_BUDGET_PORTS="$(SCHED_TO_TILE) $(TILE_TO_SCHED)" \
	  $(SYNTH_DIR)run_sta.sh $(BUILD_DIR)/sched sched crossing $(CROSSING_DIR)/from_tile.sdc
	MV_PORT_PATHS_ONLY=1 \
	  $(SYNTH_DIR)run_sta.sh $(BUILD_DIR)/tile tile crossing $(CROSSING_DIR)/from_sched.sdc

# the ram views against a reference memory, on the macro simulation models
RAM_CHECK_DIR = $(BUILD_DIR)/ramcheck
RAM_CHECK_SOURCES = $(addprefix $(SYNTH_DIR)ram/,mv_ram_sp.sv mv_ram_1r1w.sv \
	sim/fakeram7_2048x39.sv sim/fakeregfile_128x64.sv sim/fakeregfile_64x64.sv \
	mv_ram_view_check.sv mv_ram_view_tb.sv)

synth-ram-check:
	$(VERILATOR) --binary -j 2 -Wall --top-module mv_ram_view_tb \
	  -Mdir $(RAM_CHECK_DIR) $(RAM_CHECK_SOURCES)
	$(RAM_CHECK_DIR)/Vmv_ram_view_tb
