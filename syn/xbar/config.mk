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

# the first-stage beat registers are indexed by bundle, so yosys takes them
# for a 65,536-bit memory, but they are pipeline flops by design
export SYNTH_MEMORY_MAX_BITS = 65536

include $(MV_ROOT)/syn/asap7.mk
