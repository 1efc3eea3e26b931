MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

export DESIGN_NAME = mv_xbar_synth_top
export DESIGN_NICKNAME = xbar

export VERILOG_FILES = \
	$(MV_ROOT)/rtl/pkg/mv_pkg.sv \
	$(MV_ROOT)/rtl/if/mv_slot_if.sv \
	$(MV_ROOT)/rtl/if/mv_sched_if.sv \
	$(MV_ROOT)/rtl/if/mv_xbar_if.sv \
	$(MV_ROOT)/rtl/if/mv_cell_stream_if.sv \
	$(MV_ROOT)/rtl/xbar/mv_xbar_slice.sv \
	$(MV_ROOT)/rtl/xbar/mv_crossbar.sv \
	$(MV_ROOT)/syn/xbar/mv_xbar_synth_top.sv
export VERILOG_DEFINES = -DMV_BUILD_SMALL
export SDC_FILE = $(MV_ROOT)/syn/pnr/xbar/constraints.sdc

# the output slices are identical, so one is mapped and shared by all
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(MV_ROOT)/syn/fold.tcl
export MV_FOLD_MODULES = mv_xbar_slice

include $(MV_ROOT)/syn/pnr/layout.mk
