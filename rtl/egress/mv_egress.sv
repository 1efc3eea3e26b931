module mv_egress
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_cell_stream_if.egress cells,
    mv_credit_if.egress credit,
    mv_stats_if.egress stats,
    output logic tx_tvalid,
    input logic tx_tready,
    output data_t tx_tdata,
    output keep_t tx_tkeep,
    output logic tx_tlast
);

endmodule
