module mv_scheduler
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_sched_if.sched sched,
    mv_credit_if.sched credit
);

endmodule
