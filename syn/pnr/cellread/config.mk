MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

export DESIGN_NAME = mv_cellread_pnr_top
export DESIGN_NICKNAME = cellread

include $(MV_ROOT)/syn/pnr/tile.mk

export VERILOG_FILES = $(MV_TILE_SOURCES) $(MV_ROOT)/syn/pnr/cellread/mv_cellread_pnr_top.sv
export SDC_FILE = $(MV_ROOT)/syn/pnr/cellread/constraints.sdc

include $(MV_ROOT)/syn/pnr/layout.mk

# the die is sized for the banks below, and the flow takes one sizing method only
export CORE_UTILIZATION =
# two columns of four banks with a 32.4 um channel and 4.32 um margins
export DIE_AREA = 0 0 112.32 216
export CORE_AREA = 2.16 2.16 110.16 213.84
# the data pins of a bank use every M4 track of its one pin edge, so pairs of edges face a channel
export MACRO_PLACEMENT_TCL = $(MV_ROOT)/syn/pnr/cellread/macros.tcl
# metal 4 is blocked over the banks, so the data ports go on the top and bottom edges
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
