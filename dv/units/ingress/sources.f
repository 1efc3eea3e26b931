rtl/pkg/mv_pkg.sv
rtl/if/mv_slot_if.sv
rtl/if/mv_alloc_if.sv
rtl/if/mv_enq_req_if.sv
rtl/if/mv_cbuf_if.sv
rtl/if/mv_read_if.sv
rtl/if/mv_sched_if.sv
rtl/if/mv_group_lookup_if.sv
rtl/if/mv_xbar_if.sv
rtl/if/mv_cell_stream_if.sv
rtl/if/mv_stats_if.sv
rtl/if/mv_cfg_if.sv
rtl/if/mv_voq_enq_if.sv
rtl/if/mv_refcnt_if.sv
rtl/if/mv_arrival_if.sv
rtl/common/mv_ram_sp.sv
rtl/common/mv_fifo.sv
rtl/common/mv_popcount.sv
rtl/top/mv_slot_timer.sv
rtl/ingress/mv_ingress.sv
rtl/ingress/mv_ingress_checker.sv
rtl/replicator/mv_replicator.sv
rtl/replicator/mv_replicator_checker.sv
rtl/xbar/mv_cell_buffer.sv
rtl/xbar/mv_cell_read.sv
rtl/xbar/mv_xbar_slice.sv
rtl/xbar/mv_crossbar.sv
rtl/xbar/mv_xbar_checker.sv
dv/units/ingress/mv_ingress_tb.sv
