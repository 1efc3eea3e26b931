include $(MV_ROOT)/syn/asap7.mk

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100
export NUM_CORES ?= 3
export POST_FINAL_REPORT_TCL = $(MV_ROOT)/syn/pnr/signoff.tcl
