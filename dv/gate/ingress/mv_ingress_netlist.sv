// Carries the interfaces of input 0's ingress and replicator, and those of the
// switch's group table, to the flat ports of their one synthesized netlist.
// The netlist's own ingress looks up its own row of the table, and the other
// inputs look up on its peer ports.
module mv_ingress_netlist
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    input logic rx_tvalid,
    output logic rx_tready,
    input data_t rx_tdata,
    input keep_t rx_tkeep,
    input logic rx_tlast,
    input logic rx_tuser,
    mv_alloc_if.ingress alloc,
    mv_cbuf_if.ingress cbuf,
    mv_voq_enq_if.replicator voq_enq,
    mv_refcnt_if.replicator refcnt,
    mv_arrival_if.replicator arrival,
    mv_stats_if.ingress stats_ingress,
    mv_stats_if.replicator stats_replicator,
    mv_group_lookup_if.store table_lookup,
    mv_group_cfg_if.store table_cfg
);

  localparam int Row = 0;

  logic [(NumPorts-1)-1:0] peer_req;
  logic [(NumPorts-1)*GroupWidth-1:0] peer_group;
  logic [(NumPorts-1)-1:0] peer_rsp_valid;
  logic [(NumPorts-1)*NumPorts-1:0] peer_rsp_bitmap;

  // row 0 of the table is answered inside the netlist
  assign table_lookup.rsp_valid[Row]  = 1'b0;
  assign table_lookup.rsp_bitmap[Row] = '0;

  for (genvar peer = 1; peer < NumPorts; peer++) begin : g_peer
    assign peer_req[peer-1] = table_lookup.req[peer];
    assign peer_group[(peer-1)*GroupWidth+:GroupWidth] = table_lookup.group[peer];
    assign table_lookup.rsp_valid[peer] = peer_rsp_valid[peer-1];
    assign table_lookup.rsp_bitmap[peer] = peer_rsp_bitmap[(peer-1)*NumPorts+:NumPorts];
  end

  mv_ingress_pnr_top u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_start       (slot.slot_start),
      .phase            (slot.phase),
      .slot_count       (slot.slot_count),
      .cfg_active       (cfg.active),
      .out_active       (cfg.out_active),
      .rx_tvalid        (rx_tvalid),
      .rx_tready        (rx_tready),
      .rx_tdata         (rx_tdata),
      .rx_tkeep         (rx_tkeep),
      .rx_tlast         (rx_tlast),
      .rx_tuser         (rx_tuser),
      .alloc_req        (alloc.req),
      .alloc_class      (alloc.req_class),
      .alloc_rsp_valid  (alloc.rsp_valid),
      .alloc_rsp_ok     (alloc.rsp_ok),
      .alloc_rsp_ptr    (alloc.rsp_ptr),
      .discard_valid    (alloc.discard_valid),
      .discard_ptr      (alloc.discard_ptr),
      .discard_class    (alloc.discard_class),
      .cbuf_wr_en       (cbuf.wr_en),
      .cbuf_wr_beat     (cbuf.wr_beat),
      .cbuf_wr_ptr      (cbuf.wr_ptr),
      .cbuf_wr_data     (cbuf.wr_data),
      .enq_valid        (voq_enq.valid),
      .enq_ptr          (voq_enq.ptr),
      .enq_class        (voq_enq.cls),
      .enq_bitmap       (voq_enq.bitmap),
      .init_valid       (refcnt.init_valid),
      .init_ptr         (refcnt.init_ptr),
      .init_count       (refcnt.init_count),
      .release_valid    (refcnt.release_valid),
      .release_ptr      (refcnt.release_ptr),
      .arrival_valid    (arrival.valid),
      .arrival_dropped  (arrival.dropped),
      .arrival_class    (arrival.cls),
      .arrival_bitmap   (arrival.bitmap),
      .peer_lookup_req  (peer_req),
      .peer_lookup_group(peer_group),
      .peer_rsp_valid   (peer_rsp_valid),
      .peer_rsp_bitmap  (peer_rsp_bitmap),
      .group_wr_valid   (table_cfg.wr_valid),
      .group_wr_group   (table_cfg.wr_group),
      .group_wr_bitmap  (table_cfg.wr_bitmap),
      .group_rd_req     (table_cfg.rd_req),
      .group_rd_group   (table_cfg.rd_group),
      .group_rd_valid   (table_cfg.rd_valid),
      .group_rd_bitmap  (table_cfg.rd_bitmap),
      .sweep_done       (table_cfg.sweep_done),
      .stats_malformed  (stats_ingress.malformed[Row]),
      .stats_accepted   (stats_replicator.accepted[Row]),
      .stats_dropped    (stats_replicator.dropped[Row]),
      .stats_in_class   (stats_replicator.in_class[Row])
  );

endmodule
