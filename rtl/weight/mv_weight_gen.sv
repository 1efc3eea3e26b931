module mv_weight_gen
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_arrival_if.weight arrival,
    mv_weight_if.weight weight,
    mv_sched_if.weight sched
);

endmodule
