common/mv_fifo_checker.sv
ingress/mv_ingress_checker.sv
admission/mv_admission_checker.sv
admission/mv_free_list_checker.sv
admission/mv_refcount_checker.sv
replicator/mv_group_table_checker.sv
replicator/mv_replicator_checker.sv
voq/mv_voq_checker.sv
weight/mv_weight_checker.sv
sched/mv_sched_checker.sv
sched/mv_sched_booking_checker.sv
xbar/mv_xbar_checker.sv
egress/mv_egress_checker.sv
egress/mv_egress_drr_checker.sv
csr/mv_csr_checker.sv
csr/mv_stats_checker.sv
