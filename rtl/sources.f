pkg/mv_pkg.sv
common/mv_secded_pkg.sv
if/mv_alloc_if.sv
if/mv_arrival_if.sv
if/mv_cbuf_if.sv
if/mv_cell_stream_if.sv
if/mv_cfg_if.sv
if/mv_credit_if.sv
if/mv_ecc_link_if.sv
if/mv_enq_req_if.sv
if/mv_err_if.sv
if/mv_flush_if.sv
if/mv_group_cfg_if.sv
if/mv_group_lookup_if.sv
if/mv_read_if.sv
if/mv_refcnt_if.sv
if/mv_sched_if.sv
if/mv_slot_if.sv
if/mv_stats_if.sv
if/mv_voq_enq_if.sv
if/mv_weight_if.sv
if/mv_xbar_if.sv
if/mv_limit_if.sv
if/mv_mark_rand_if.sv
common/mv_fifo.sv
common/mv_popcount.sv
common/mv_ram_1r1w.sv
common/mv_ram_sp.sv
common/mv_rr_arb.sv
common/mv_secded_dec.sv
common/mv_secded_enc.sv
ingress/mv_ingress.sv
admission/mv_admission.sv
admission/mv_admission_release.sv
admission/mv_free_list.sv
admission/mv_refcount.sv
replicator/mv_group_copy.sv
replicator/mv_group_table.sv
replicator/mv_replicator.sv
voq/mv_voq_mgr.sv
voq/mv_mark_rng.sv
weight/mv_weight_decay.sv
weight/mv_weight_gen.sv
weight/mv_weight_lane.sv
weight/mv_weight_log.sv
sched/mv_sched_arb_bank.sv
sched/mv_sched_engine.sv
sched/mv_sched_extend.sv
sched/mv_sched_max_arb.sv
sched/mv_sched_reserve.sv
sched/mv_sched_age_hold.sv
sched/mv_scheduler.sv
xbar/mv_cell_buffer.sv
xbar/mv_cell_read.sv
xbar/mv_xbar_slice.sv
xbar/mv_crossbar.sv
egress/mv_egress.sv
egress/mv_egress_drr.sv
csr/mv_stats_bank.sv
csr/mv_stats.sv
csr/mv_csr.sv
top/mv_input_tile.sv
top/mv_slot_timer.sv
top/mv_flush_ctrl.sv
top/mv_switch.sv
