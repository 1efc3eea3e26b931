MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

export DESIGN_NAME = mv_tile_synth_top
export DESIGN_NICKNAME = tile

include $(MV_ROOT)/syn/pnr/tile.mk

export VERILOG_FILES = $(MV_TILE_SOURCES) $(MV_ROOT)/syn/tile/mv_tile_synth_top.sv
export SDC_FILE = $(MV_ROOT)/syn/pnr/tile/constraints.sdc

# every unit keeps its own module, so the synthesis report counts cells by unit
export SYNTH_HIERARCHICAL = 1

include $(MV_ROOT)/syn/pnr/layout.mk
