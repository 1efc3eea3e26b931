MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mv_xbar_synth_top
export DESIGN_NICKNAME = xbar

export VERILOG_FILES = \
	$(MV_ROOT)/rtl/pkg/mv_pkg.sv \
	$(MV_ROOT)/rtl/if/mv_slot_if.sv \
	$(MV_ROOT)/rtl/if/mv_sched_if.sv \
	$(MV_ROOT)/rtl/if/mv_xbar_if.sv \
	$(MV_ROOT)/rtl/if/mv_cell_stream_if.sv \
	$(MV_ROOT)/rtl/xbar/mv_crossbar.sv \
	$(MV_ROOT)/syn/xbar/mv_xbar_synth_top.sv
export VERILOG_DEFINES = -DMV_BUILD_LARGE
export SDC_FILE = $(MV_ROOT)/syn/xbar/constraints.sdc

include $(MV_ROOT)/syn/asap7.mk
