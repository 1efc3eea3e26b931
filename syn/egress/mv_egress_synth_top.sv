module mv_egress_synth_top
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        slot_start,
    input  phase_t      phase,
    input  slot_count_t slot_count,
    input  cfg_t        cfg_active,
    input  logic        in_valid,
    input  logic        in_first,
    input  logic        in_last,
    input  logic        in_mark,
    input  data_t       in_data,
    output logic        credit_return,
    output logic        served,
    output class_t      served_class,
    output logic        discarded,
    output class_t      discard_class,
    output logic        marked,
    output class_t      mark_class,
    input  logic        flushing,
    output logic        egress_busy,
    output logic        tx_tvalid,
    input  logic        tx_tready,
    output data_t       tx_tdata,
    output keep_t       tx_tkeep,
    output logic        tx_tlast
);

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_cell_stream_if cells ();
  mv_credit_if credit ();
  mv_stats_if stats ();
  mv_flush_if flush ();

  // flat ports to the unit's own row of each interface
  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign cfg.active = cfg_active;
  assign cfg.out_active = cfg_active.out_enable;
  assign cells.valid[Index] = in_valid;
  assign cells.first[Index] = in_first;
  assign cells.last[Index] = in_last;
  assign cells.mark[Index] = in_mark;
  assign cells.data[Index] = in_data;
  assign credit_return = credit.credit_return[Index];
  assign served = stats.served[Index];
  assign served_class = stats.out_class[Index];
  assign discarded = stats.discarded[Index];
  assign discard_class = stats.discard_class[Index];
  assign marked = stats.marked[Index];
  assign mark_class = stats.mark_class[Index];
  assign flush.flushing[Index] = flushing;
  assign egress_busy = flush.egress_busy[Index];

  mv_egress #(
      .Index(Index)
  ) u_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot.unit),
      .cfg      (cfg.unit),
      .cells    (cells.egress),
      .credit   (credit.egress),
      .stats    (stats.egress),
      .flush    (flush.egress),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tdata (tx_tdata),
      .tx_tkeep (tx_tkeep),
      .tx_tlast (tx_tlast)
  );

endmodule
