MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

export DESIGN_NAME = mv_switch
export DESIGN_NICKNAME = switch

MV_MACROS = fakeram7_64x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# the cell buffer banks go on fakeram7_64x256, which MV_RAM_SP_64X256 picks in
# the synthesis view of the single-port wrapper, and the egress buffers on
# fakeregfile_64x64
MV_RAM_WRAPPERS = common/mv_ram_sp.sv common/mv_ram_1r1w.sv
export VERILOG_FILES = \
	$(addprefix $(MV_ROOT)/rtl/,$(filter-out $(MV_RAM_WRAPPERS),$(shell cat $(MV_ROOT)/rtl/sources.f))) \
	$(MV_ROOT)/syn/ram/mv_ram_sp.sv \
	$(MV_ROOT)/syn/ram/mv_ram_1r1w.sv
export VERILOG_DEFINES = -DMV_BUILD_PNR -DMV_RAM_SP_64X256
export SDC_FILE = $(MV_ROOT)/syn/pnr/switch/constraints.sdc

# every unit keeps its own module, so the synthesis report counts cells by
# unit, and identical instances are mapped once
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(MV_ROOT)/syn/pnr/switch/fold.tcl

include $(MV_ROOT)/syn/pnr/layout.mk
