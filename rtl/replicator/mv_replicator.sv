module mv_replicator
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_enq_req_if.replicator enq_req,
    mv_voq_enq_if.replicator voq_enq,
    mv_refcnt_if.replicator refcnt,
    mv_arrival_if.replicator arrival,
    mv_stats_if.replicator stats
);

endmodule
