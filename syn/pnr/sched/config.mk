MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

export DESIGN_NAME = mv_sched_synth_top
export DESIGN_NICKNAME = sched

export VERILOG_FILES = \
	$(MV_ROOT)/rtl/pkg/mv_pkg.sv \
	$(MV_ROOT)/rtl/if/mv_slot_if.sv \
	$(MV_ROOT)/rtl/if/mv_cfg_if.sv \
	$(MV_ROOT)/rtl/if/mv_sched_if.sv \
	$(MV_ROOT)/rtl/if/mv_credit_if.sv \
	$(MV_ROOT)/rtl/sched/mv_sched_max_arb.sv \
	$(MV_ROOT)/rtl/sched/mv_sched_arb_bank.sv \
	$(MV_ROOT)/rtl/sched/mv_sched_engine.sv \
	$(MV_ROOT)/rtl/sched/mv_sched_reserve.sv \
	$(MV_ROOT)/rtl/sched/mv_sched_age_hold.sv \
	$(MV_ROOT)/rtl/sched/mv_sched_extend.sv \
	$(MV_ROOT)/rtl/sched/mv_scheduler.sv \
	$(MV_ROOT)/syn/sched/mv_sched_synth_top.sv
export VERILOG_DEFINES = -DMV_BUILD_SMALL
export SDC_FILE = $(MV_ROOT)/syn/pnr/sched/constraints.sdc

# each module is mapped on its own, and the identical key arbiters and engines
# share one module, as in the synthesis run of the large build
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(MV_ROOT)/syn/fold.tcl
export MV_FOLD_MODULES = mv_sched_max_arb mv_sched_arb_bank mv_sched_engine

include $(MV_ROOT)/syn/pnr/layout.mk
