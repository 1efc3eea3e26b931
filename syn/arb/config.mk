MV_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = mv_arb_synth_top
export DESIGN_NICKNAME = arb

export VERILOG_FILES = \
	$(MV_ROOT)/rtl/sched/mv_sched_max_arb.sv \
	$(MV_ROOT)/syn/arb/mv_arb_synth_top.sv
export SDC_FILE = $(MV_ROOT)/syn/arb/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE =
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
