MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mv_tile_synth_top
export DESIGN_NICKNAME = tile

include $(MV_ROOT)/syn/macros.mk

export VERILOG_FILES = $(MV_SOURCES) $(MV_ROOT)/syn/tile/mv_tile_synth_top.sv
export VERILOG_DEFINES = -DMV_BUILD_LARGE
export SDC_FILE = $(MV_ROOT)/syn/tile/constraints.sdc
export SYNTH_HIERARCHICAL = 1

include $(MV_ROOT)/syn/asap7.mk
