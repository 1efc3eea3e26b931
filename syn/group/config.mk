MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mv_group_synth_top
export DESIGN_NICKNAME = group

include $(MV_ROOT)/syn/macros.mk

export VERILOG_FILES = \
	$(MV_ROOT)/rtl/pkg/mv_pkg.sv \
	$(MV_ROOT)/rtl/if/mv_group_lookup_if.sv \
	$(MV_ROOT)/rtl/if/mv_group_cfg_if.sv \
	$(MV_ROOT)/syn/ram/mv_ram_1r1w.sv \
	$(MV_ROOT)/rtl/replicator/mv_group_copy.sv \
	$(MV_ROOT)/rtl/replicator/mv_group_table.sv \
	$(MV_ROOT)/syn/group/mv_group_synth_top.sv
export VERILOG_DEFINES = -DMV_BUILD_LARGE
export SDC_FILE = $(MV_ROOT)/syn/group/constraints.sdc

# flat mapping merges the identical write registers of the copies into one
# that drives every macro, so every module is kept, however small
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

include $(MV_ROOT)/syn/asap7.mk
