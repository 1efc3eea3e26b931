MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

export DESIGN_NAME = mv_egress_synth_top
export DESIGN_NICKNAME = egress

include $(MV_ROOT)/syn/macros.mk

export VERILOG_FILES = $(MV_SOURCES) $(MV_ROOT)/syn/egress/mv_egress_synth_top.sv
export VERILOG_DEFINES = -DMV_BUILD_SMALL
export SDC_FILE = $(MV_ROOT)/syn/pnr/egress/constraints.sdc

include $(MV_ROOT)/syn/pnr/layout.mk
