module mv_switch
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // receive, one AXI4-Stream port per input
    input  logic [NumPorts-1:0]                rx_tvalid,
    output logic [NumPorts-1:0]                rx_tready,
    input  logic [NumPorts-1:0][DataWidth-1:0] rx_tdata,
    input  logic [NumPorts-1:0][BeatBytes-1:0] rx_tkeep,
    input  logic [NumPorts-1:0]                rx_tlast,
    input  logic [NumPorts-1:0]                rx_tuser,

    // per-input per-class pause toward the line card
    output logic [NumPorts-1:0][NumClasses-1:0] xoff,

    // transmit, one AXI4-Stream port per output
    output logic [NumPorts-1:0]                tx_tvalid,
    input  logic [NumPorts-1:0]                tx_tready,
    output logic [NumPorts-1:0][DataWidth-1:0] tx_tdata,
    output logic [NumPorts-1:0][BeatBytes-1:0] tx_tkeep,
    output logic [NumPorts-1:0]                tx_tlast,

    // apb
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_sched_if sched ();
  mv_group_lookup_if lookup ();
  mv_group_cfg_if group_cfg ();
  mv_xbar_if xbar ();
  mv_cell_stream_if cells ();
  mv_credit_if credit ();
  mv_err_if err ();
  mv_stats_if stats ();
  mv_flush_if flush ();

  mv_slot_timer u_slot_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.timer)
  );

  mv_flush_ctrl u_flush_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.unit),
      .cfg  (cfg.flush),
      .flush(flush.ctrl)
  );

  // input tiles
  for (genvar input_index = 0; input_index < NumPorts; input_index++) begin : g_input
    logic inject_here;

    assign inject_here = err.inject_valid && (err.inject_input == port_t'(input_index));

    mv_input_tile u_tile (
        .clk               (clk),
        .rst_n             (rst_n),
        .slot_start        (slot.slot_start),
        .phase             (slot.phase),
        .slot_count        (slot.slot_count),
        .cfg_active        (cfg.active),
        .out_active        (cfg.out_active),
        .sweep_done        (group_cfg.sweep_done),
        .rx_tvalid         (rx_tvalid[input_index]),
        .rx_tready         (rx_tready[input_index]),
        .rx_tdata          (rx_tdata[input_index]),
        .rx_tkeep          (rx_tkeep[input_index]),
        .rx_tlast          (rx_tlast[input_index]),
        .rx_tuser          (rx_tuser[input_index]),
        .xoff              (xoff[input_index]),
        .lookup_req        (lookup.req[input_index]),
        .lookup_group      (lookup.group[input_index]),
        .lookup_rsp_valid  (lookup.rsp_valid[input_index]),
        .lookup_rsp_bitmap (lookup.rsp_bitmap[input_index]),
        .voq_len           (sched.voq_len[input_index]),
        .voq_key           (sched.voq_key[input_index]),
        .tile_fenced       (sched.fenced[input_index]),
        .match_valid       (sched.match_valid[input_index]),
        .match_out         (sched.match_out[input_index]),
        .ext_cand          (sched.ext_cand[input_index]),
        .commit_valid      (sched.commit_valid[input_index]),
        .commit_bitmap     (sched.commit_bitmap[input_index]),
        .xbar_valid        (xbar.in_valid[input_index]),
        .xbar_data         (xbar.in_data[input_index]),
        .xbar_mark         (xbar.in_mark[input_index]),
        .sbe_count         (err.sbe_count[input_index]),
        .dbe               (err.dbe[input_index]),
        .dbe_mem           (err.dbe_mem[input_index]),
        .dbe_mask          (err.dbe_mask[input_index]),
        .dbe_addr          (err.dbe_addr[input_index]),
        .inject_valid      (inject_here),
        .inject_mem        (err.inject_mem),
        .inject_double     (err.inject_double),
        .flushing          (flush.flushing),
        .tile_busy         (flush.tile_busy[input_index]),
        .stat_malformed    (stats.malformed[input_index]),
        .stat_accepted     (stats.accepted[input_index]),
        .stat_dropped      (stats.dropped[input_index]),
        .stat_in_class     (stats.in_class[input_index]),
        .stat_flushed      (stats.flushed[input_index]),
        .stat_flush_class  (stats.flush_class[input_index]),
        .stat_flush_count  (stats.flush_count[input_index]),
        .stat_buf_used     (stats.buf_used[input_index]),
        .stat_lossless_drop(stats.lossless_drop[input_index])
    );
  end

  mv_group_table u_group_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .lookup   (lookup.store),
      .group_cfg(group_cfg.store)
  );

  mv_scheduler u_scheduler (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot.unit),
      .cfg   (cfg.unit),
      .sched (sched.sched),
      .credit(credit.sched)
  );

  mv_crossbar u_crossbar (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.unit),
      .sched(sched.xbar),
      .xbar (xbar.xbar),
      .cells(cells.xbar)
  );

  // output units
  for (genvar output_index = 0; output_index < NumPorts; output_index++) begin : g_output
    mv_egress #(
        .Index(output_index)
    ) u_egress (
        .clk      (clk),
        .rst_n    (rst_n),
        .slot     (slot.unit),
        .cfg      (cfg.unit),
        .cells    (cells.egress),
        .credit   (credit.egress),
        .stats    (stats.egress),
        .flush    (flush.egress),
        .tx_tvalid(tx_tvalid[output_index]),
        .tx_tready(tx_tready[output_index]),
        .tx_tdata (tx_tdata[output_index]),
        .tx_tkeep (tx_tkeep[output_index]),
        .tx_tlast (tx_tlast[output_index])
    );
  end

  mv_csr u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot.unit),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .cfg      (cfg.csr),
      .group_cfg(group_cfg.csr),
      .err      (err.csr),
      .stats    (stats.csr),
      .flush    (flush.csr),
      .irq      (irq)
  );

endmodule
