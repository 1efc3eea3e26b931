module mv_voq_mgr
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_voq_enq_if.voq voq_enq,
    mv_refcnt_if.voq refcnt,
    mv_weight_if.voq weight,
    mv_sched_if.voq sched,
    mv_read_if.voq read,
    mv_ecc_link_if.voq ecc_link
);

endmodule
