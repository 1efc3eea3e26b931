module mv_input_tile
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot timing and configuration
    input logic        slot_start,
    input phase_t      phase,
    input slot_count_t slot_count,
    input cfg_t        cfg_active,
    input port_mask_t  out_active,
    input logic        sweep_done,

    // receive
    input  logic                   rx_tvalid,
    output logic                   rx_tready,
    input  data_t                  rx_tdata,
    input  keep_t                  rx_tkeep,
    input  logic                   rx_tlast,
    input  logic                   rx_tuser,
    output logic  [NumClasses-1:0] xoff,

    // group table
    output logic       lookup_req,
    output group_t     lookup_group,
    input  logic       lookup_rsp_valid,
    input  port_mask_t lookup_rsp_bitmap,

    // scheduler
    output len_t       voq_len      [NumPorts],
    output key_t       voq_key      [NumPorts],
    output logic       tile_fenced,
    input  logic       match_valid,
    input  port_t      match_out,
    output port_mask_t ext_cand,
    input  logic       commit_valid,
    input  port_mask_t commit_bitmap,

    // crossbar
    output logic       xbar_valid,
    output data_t      xbar_data,
    output port_mask_t xbar_mark,

    // memory errors, inject_valid already decoded for this input
    output sbe_count_t sbe_count    [NumMems],
    output logic       dbe,
    output mem_id_t    dbe_mem,
    output mem_mask_t  dbe_mask,
    output ptr_t       dbe_addr,
    input  logic       inject_valid,
    input  mem_id_t    inject_mem,
    input  logic       inject_double,

    // output flush
    input  port_mask_t flushing,
    output port_mask_t tile_busy,

    // statistics events
    output logic   stat_malformed,
    output logic   stat_accepted,
    output logic   stat_dropped,
    output class_t stat_in_class,
    output logic   stat_flushed,
    output class_t stat_flush_class,
    output len_t   stat_flush_count,
    output len_t   stat_buf_used,
    output logic   stat_lossless_drop
);

  // Units index the shared bundles by their Index. Inside the tile they get
  // local bundles in which row 0 is this input, so every tile is the same
  // module and the testbench model can compile the tile once for all inputs.
  localparam int Row = 0;

  // local copies of the shared bundles
  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_group_lookup_if lookup ();
  mv_sched_if sched ();
  mv_xbar_if xbar ();
  mv_err_if err ();
  mv_flush_if flush ();
  mv_stats_if stats ();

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
  mv_limit_if limit ();
  mv_mark_rand_if mark_rand ();

  // inputs to the local bundles
  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign cfg.active = cfg_active;
  assign cfg.out_active = out_active;

  assign lookup.rsp_valid = port_mask_t'(lookup_rsp_valid);
  assign lookup.rsp_bitmap = '{default: lookup_rsp_bitmap};

  assign sched.match_valid = port_mask_t'(match_valid);
  assign sched.match_out = '{default: match_out};
  assign sched.commit_valid = port_mask_t'(commit_valid);
  assign sched.commit_bitmap = '{default: commit_bitmap};

  assign err.inject_valid = inject_valid;
  assign err.inject_input = port_t'(Row);
  assign err.inject_mem = inject_mem;
  assign err.inject_double = inject_double;

  assign flush.flushing = flushing;

  // outputs from row 0
  assign lookup_req = lookup.req[Row];
  assign lookup_group = lookup.group[Row];

  assign voq_len = sched.voq_len[Row];
  assign voq_key = sched.voq_key[Row];
  assign tile_fenced = sched.fenced[Row];
  assign ext_cand = sched.ext_cand[Row];

  assign xbar_valid = xbar.in_valid[Row];
  assign xbar_data = xbar.in_data[Row];
  assign xbar_mark = xbar.in_mark[Row];

  assign sbe_count = err.sbe_count[Row];
  assign dbe = err.dbe[Row];
  assign dbe_mem = err.dbe_mem[Row];
  assign dbe_mask = err.dbe_mask[Row];
  assign dbe_addr = err.dbe_addr[Row];

  assign tile_busy = flush.tile_busy[Row];

  assign stat_malformed = stats.malformed[Row];
  assign stat_accepted = stats.accepted[Row];
  assign stat_dropped = stats.dropped[Row];
  assign stat_in_class = stats.in_class[Row];
  assign stat_flushed = stats.flushed[Row];
  assign stat_flush_class = stats.flush_class[Row];
  assign stat_flush_count = stats.flush_count[Row];
  assign stat_buf_used = stats.buf_used[Row];
  assign stat_lossless_drop = stats.lossless_drop[Row];

  mv_ingress #(
      .Index(Row)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot.unit),
      .sweep_done(sweep_done),
      .rx_tvalid (rx_tvalid),
      .rx_tready (rx_tready),
      .rx_tdata  (rx_tdata),
      .rx_tkeep  (rx_tkeep),
      .rx_tlast  (rx_tlast),
      .rx_tuser  (rx_tuser),
      .alloc     (alloc.ingress),
      .lookup    (lookup.ingress),
      .enq       (enq_req.ingress),
      .cbuf      (cbuf.ingress),
      .stats     (stats.ingress)
  );

  mv_admission #(
      .Index(Row)
  ) u_admission (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot.unit),
      .cfg     (cfg.unit),
      .alloc   (alloc.admission),
      .refcnt  (refcnt.admission),
      .ecc_link(ecc_link.admission),
      .err     (err.admission),
      .sched   (sched.admission),
      .stats   (stats.admission),
      .limit   (limit.admission),
      .xoff    (xoff)
  );

  mv_replicator #(
      .Index(Row)
  ) u_replicator (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot.unit),
      .cfg    (cfg.unit),
      .enq_req(enq_req.replicator),
      .voq_enq(voq_enq.replicator),
      .refcnt (refcnt.replicator),
      .arrival(arrival.replicator),
      .stats  (stats.replicator)
  );

  mv_voq_mgr #(
      .Index(Row)
  ) u_voq_mgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot.unit),
      .cfg      (cfg.unit),
      .voq_enq  (voq_enq.voq),
      .refcnt   (refcnt.voq),
      .weight   (weight.voq),
      .sched    (sched.voq),
      .read     (read.voq),
      .ecc_link (ecc_link.voq),
      .flush    (flush.tile),
      .stats    (stats.voq),
      .limit    (limit.voq),
      .mark_rand(mark_rand.voq)
  );

  mv_mark_rng u_mark_rng (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot.unit),
      .mark_rand(mark_rand.rng)
  );

  mv_weight_gen #(
      .Index(Row)
  ) u_weight_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot.unit),
      .cfg    (cfg.unit),
      .arrival(arrival.weight),
      .weight (weight.weight),
      .sched  (sched.weight)
  );

  mv_cell_buffer u_cell_buffer (
      .clk (clk),
      .cbuf(cbuf.buffer)
  );

  mv_cell_read #(
      .Index(Row)
  ) u_cell_read (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.unit),
      .read (read.reader),
      .cbuf (cbuf.reader),
      .xbar (xbar.reader)
  );

endmodule
