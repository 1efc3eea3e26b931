MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

export DESIGN_NAME = mv_ingress_pnr_top
export DESIGN_NICKNAME = ingress

include $(MV_ROOT)/syn/pnr/tile.mk

export VERILOG_FILES = $(MV_TILE_SOURCES) $(MV_ROOT)/syn/pnr/ingress/mv_ingress_pnr_top.sv
export SDC_FILE = $(MV_ROOT)/syn/pnr/ingress/constraints.sdc

include $(MV_ROOT)/syn/pnr/layout.mk
