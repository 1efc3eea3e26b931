// Stands in for the rtl egress unit. Output 0 runs on the synthesized netlist,
// which was mapped for that index, and every other output on the rtl, which the
// build renames to mv_egress_rtl.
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
    mv_flush_if.egress flush,
    output logic tx_tvalid,
    input logic tx_tready,
    output data_t tx_tdata,
    output keep_t tx_tkeep,
    output logic tx_tlast
);

  if (Index == 0) begin : g_netlist
    mv_egress_synth_top u_netlist (
        .clk          (clk),
        .rst_n        (rst_n),
        .slot_start   (slot.slot_start),
        .phase        (slot.phase),
        .slot_count   (slot.slot_count),
        .cfg_active   (cfg.active),
        .in_valid     (cells.valid[Index]),
        .in_first     (cells.first[Index]),
        .in_last      (cells.last[Index]),
        .in_mark      (cells.mark[Index]),
        .in_data      (cells.data[Index]),
        .credit_return(credit.credit_return[Index]),
        .served       (stats.served[Index]),
        .served_class (stats.out_class[Index]),
        .discarded    (stats.discarded[Index]),
        .discard_class(stats.discard_class[Index]),
        .marked       (stats.marked[Index]),
        .mark_class   (stats.mark_class[Index]),
        .flushing     (flush.flushing[Index]),
        .egress_busy  (flush.egress_busy[Index]),
        .tx_tvalid    (tx_tvalid),
        .tx_tready    (tx_tready),
        .tx_tdata     (tx_tdata),
        .tx_tkeep     (tx_tkeep),
        .tx_tlast     (tx_tlast)
    );
  end else begin : g_rtl
    mv_egress_rtl #(
        .Index(Index)
    ) u_rtl (
        .clk      (clk),
        .rst_n    (rst_n),
        .slot     (slot),
        .cfg      (cfg),
        .cells    (cells),
        .credit   (credit),
        .stats    (stats),
        .flush    (flush),
        .tx_tvalid(tx_tvalid),
        .tx_tready(tx_tready),
        .tx_tdata (tx_tdata),
        .tx_tkeep (tx_tkeep),
        .tx_tlast (tx_tlast)
    );
  end

endmodule
