MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mv_arb_synth_top
export DESIGN_NICKNAME = arb

export VERILOG_FILES = \
	$(MV_ROOT)/rtl/sched/mv_sched_max_arb.sv \
	$(MV_ROOT)/syn/arb/mv_arb_synth_top.sv
export SDC_FILE = $(MV_ROOT)/syn/arb/constraints.sdc

include $(MV_ROOT)/syn/asap7.mk
