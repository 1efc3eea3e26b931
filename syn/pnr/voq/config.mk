MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

export DESIGN_NAME = mv_voq_pnr_top
export DESIGN_NICKNAME = voq

include $(MV_ROOT)/syn/pnr/tile.mk

export VERILOG_FILES = $(MV_TILE_SOURCES) $(MV_ROOT)/syn/pnr/voq/mv_voq_pnr_top.sv
export SDC_FILE = $(MV_ROOT)/syn/pnr/voq/constraints.sdc

include $(MV_ROOT)/syn/pnr/layout.mk
