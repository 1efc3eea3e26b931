module mv_admission
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_alloc_if.admission alloc,
    mv_refcnt_if.admission refcnt,
    mv_ecc_link_if.admission ecc_link,
    mv_err_if.admission err,
    mv_sched_if.admission sched,
    mv_stats_if.admission stats,
    output logic [NumClasses-1:0] xoff
);

endmodule
