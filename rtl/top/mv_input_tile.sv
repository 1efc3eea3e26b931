module mv_input_tile
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    input logic sweep_done,

    input  logic   rx_tvalid,
    output logic   rx_tready,
    input  data_t  rx_tdata,
    input  keep_t  rx_tkeep,
    input  logic   rx_tlast,
    input  logic   rx_tuser,
    output logic [NumClasses-1:0] xoff,

    mv_group_lookup_if.ingress lookup,
    mv_sched_if.voq sched_voq,
    mv_sched_if.weight sched_weight,
    mv_sched_if.admission sched_admission,
    mv_xbar_if.reader xbar,
    mv_err_if.admission err,
    mv_flush_if.tile flush,
    mv_stats_if.ingress stats_ingress,
    mv_stats_if.replicator stats_replicator,
    mv_stats_if.admission stats_admission,
    mv_stats_if.voq stats_voq
);

  // tile links
  mv_alloc_if alloc ();
  mv_enq_req_if enq_req ();
  mv_voq_enq_if voq_enq ();
  mv_refcnt_if refcnt ();
  mv_arrival_if arrival ();
  mv_weight_if weight ();
  mv_cbuf_if cbuf ();
  mv_read_if read ();
  mv_ecc_link_if ecc_link ();

  mv_ingress #(
      .Index(Index)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot),
      .sweep_done(sweep_done),
      .rx_tvalid (rx_tvalid),
      .rx_tready (rx_tready),
      .rx_tdata  (rx_tdata),
      .rx_tkeep  (rx_tkeep),
      .rx_tlast  (rx_tlast),
      .rx_tuser  (rx_tuser),
      .alloc     (alloc.ingress),
      .lookup    (lookup),
      .enq       (enq_req.ingress),
      .cbuf      (cbuf.ingress),
      .stats     (stats_ingress)
  );

  mv_admission #(
      .Index(Index)
  ) u_admission (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot),
      .cfg     (cfg),
      .alloc   (alloc.admission),
      .refcnt  (refcnt.admission),
      .ecc_link(ecc_link.admission),
      .err     (err),
      .sched   (sched_admission),
      .stats   (stats_admission),
      .xoff    (xoff)
  );

  mv_replicator #(
      .Index(Index)
  ) u_replicator (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot),
      .cfg    (cfg),
      .enq_req(enq_req.replicator),
      .voq_enq(voq_enq.replicator),
      .refcnt (refcnt.replicator),
      .arrival(arrival.replicator),
      .stats  (stats_replicator)
  );

  mv_voq_mgr #(
      .Index(Index)
  ) u_voq_mgr (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot),
      .cfg     (cfg),
      .voq_enq (voq_enq.voq),
      .refcnt  (refcnt.voq),
      .weight  (weight.voq),
      .sched   (sched_voq),
      .read    (read.voq),
      .ecc_link(ecc_link.voq),
      .flush   (flush),
      .stats   (stats_voq)
  );

  mv_weight_gen #(
      .Index(Index)
  ) u_weight_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot),
      .cfg    (cfg),
      .arrival(arrival.weight),
      .weight (weight.weight),
      .sched  (sched_weight)
  );

  mv_cell_buffer u_cell_buffer (
      .clk (clk),
      .cbuf(cbuf.buffer)
  );

  mv_cell_read #(
      .Index(Index)
  ) u_cell_read (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .read (read.reader),
      .cbuf (cbuf.reader),
      .xbar (xbar)
  );

endmodule
