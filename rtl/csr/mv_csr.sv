module mv_csr
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    mv_cfg_if.csr cfg,
    mv_group_cfg_if.csr group_cfg,
    mv_err_if.csr err,
    mv_stats_if.csr stats,
    output logic irq
);

endmodule
