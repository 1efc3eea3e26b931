module mv_ingress_pnr_top
  import mv_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      slot_start,
    input  phase_t                                    phase,
    input  slot_count_t                               slot_count,
    input  cfg_t                                      cfg_active,
    input  port_mask_t                                out_active,
    input  logic                                      rx_tvalid,
    output logic                                      rx_tready,
    input  data_t                                     rx_tdata,
    input  keep_t                                     rx_tkeep,
    input  logic                                      rx_tlast,
    input  logic                                      rx_tuser,
    output logic                                      alloc_req,
    output class_t                                    alloc_class,
    input  logic                                      alloc_rsp_valid,
    input  logic                                      alloc_rsp_ok,
    input  ptr_t                                      alloc_rsp_ptr,
    output logic                                      discard_valid,
    output ptr_t                                      discard_ptr,
    output class_t                                    discard_class,
    output logic                                      cbuf_wr_en,
    output beat_t                                     cbuf_wr_beat,
    output ptr_t                                      cbuf_wr_ptr,
    output data_t                                     cbuf_wr_data,
    output logic                                      enq_valid,
    output ptr_t                                      enq_ptr,
    output class_t                                    enq_class,
    output port_mask_t                                enq_bitmap,
    output logic                                      init_valid,
    output ptr_t                                      init_ptr,
    output refcount_t                                 init_count,
    output logic                                      release_valid,
    output ptr_t                                      release_ptr,
    output logic                                      arrival_valid,
    output logic                                      arrival_dropped,
    output class_t                                    arrival_class,
    output port_mask_t                                arrival_bitmap,
    input  logic        [           (NumPorts-1)-1:0] peer_lookup_req,
    input  logic        [(NumPorts-1)*GroupWidth-1:0] peer_lookup_group,
    output logic        [           (NumPorts-1)-1:0] peer_rsp_valid,
    output logic        [  (NumPorts-1)*NumPorts-1:0] peer_rsp_bitmap,
    input  logic                                      group_wr_valid,
    input  group_t                                    group_wr_group,
    input  port_mask_t                                group_wr_bitmap,
    input  logic                                      group_rd_req,
    input  group_t                                    group_rd_group,
    output logic                                      group_rd_valid,
    output port_mask_t                                group_rd_bitmap,
    output logic                                      sweep_done,
    output logic                                      stats_malformed,
    output logic                                      stats_accepted,
    output logic                                      stats_dropped,
    output class_t                                    stats_in_class
);

  localparam int Row = 0;

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_group_lookup_if lookup ();
  mv_group_lookup_if table_lookup ();
  mv_group_cfg_if group_cfg ();
  mv_stats_if stats ();
  mv_alloc_if alloc ();
  mv_enq_req_if enq_req ();
  mv_voq_enq_if voq_enq ();
  mv_refcnt_if refcnt ();
  mv_arrival_if arrival ();
  mv_cbuf_if cbuf ();

  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign cfg.active = cfg_active;
  assign cfg.out_active = out_active;

  // The ingress drives the whole request vector of its own bundle, so the
  // table gets a bundle of its own, with the other inputs on the peer ports.
  assign table_lookup.req[Row] = lookup.req[Row];
  assign table_lookup.group[Row] = lookup.group[Row];
  assign lookup.rsp_valid[Row] = table_lookup.rsp_valid[Row];
  assign lookup.rsp_bitmap[Row] = table_lookup.rsp_bitmap[Row];

  for (genvar peer = 1; peer < NumPorts; peer++) begin : g_peer
    assign table_lookup.req[peer] = peer_lookup_req[peer-1];
    assign table_lookup.group[peer] = peer_lookup_group[(peer-1)*GroupWidth+:GroupWidth];
    assign peer_rsp_valid[peer-1] = table_lookup.rsp_valid[peer];
    assign peer_rsp_bitmap[(peer-1)*NumPorts+:NumPorts] = table_lookup.rsp_bitmap[peer];
  end

  assign group_cfg.wr_valid = group_wr_valid;
  assign group_cfg.wr_group = group_wr_group;
  assign group_cfg.wr_bitmap = group_wr_bitmap;
  assign group_cfg.rd_req = group_rd_req;
  assign group_cfg.rd_group = group_rd_group;
  assign group_rd_valid = group_cfg.rd_valid;
  assign group_rd_bitmap = group_cfg.rd_bitmap;
  assign sweep_done = group_cfg.sweep_done;

  assign alloc_req = alloc.req;
  assign alloc_class = alloc.req_class;
  assign alloc.rsp_valid = alloc_rsp_valid;
  assign alloc.rsp_ok = alloc_rsp_ok;
  assign alloc.rsp_ptr = alloc_rsp_ptr;
  assign discard_valid = alloc.discard_valid;
  assign discard_ptr = alloc.discard_ptr;
  assign discard_class = alloc.discard_class;

  assign cbuf_wr_en = cbuf.wr_en;
  assign cbuf_wr_beat = cbuf.wr_beat;
  assign cbuf_wr_ptr = cbuf.wr_ptr;
  assign cbuf_wr_data = cbuf.wr_data;

  assign enq_valid = voq_enq.valid;
  assign enq_ptr = voq_enq.ptr;
  assign enq_class = voq_enq.cls;
  assign enq_bitmap = voq_enq.bitmap;

  assign init_valid = refcnt.init_valid;
  assign init_ptr = refcnt.init_ptr;
  assign init_count = refcnt.init_count;
  assign release_valid = refcnt.release_valid;
  assign release_ptr = refcnt.release_ptr;

  assign arrival_valid = arrival.valid;
  assign arrival_dropped = arrival.dropped;
  assign arrival_class = arrival.cls;
  assign arrival_bitmap = arrival.bitmap;

  assign stats_malformed = stats.malformed[Row];
  assign stats_accepted = stats.accepted[Row];
  assign stats_dropped = stats.dropped[Row];
  assign stats_in_class = stats.in_class[Row];

  mv_group_table u_group_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .lookup   (table_lookup.store),
      .group_cfg(group_cfg.store)
  );

  mv_ingress #(
      .Index(Row)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot.unit),
      .sweep_done(group_cfg.sweep_done),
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

endmodule
