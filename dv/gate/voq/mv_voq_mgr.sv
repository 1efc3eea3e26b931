// stands in for the rtl queue manager so that every input tile runs on its
// synthesized netlist, which was mapped for the tile's own row 0. The netlist
// holds its own copy of the mark generator, so mark_rand is not read.
module mv_voq_mgr
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_voq_enq_if.voq voq_enq,
    mv_refcnt_if.voq refcnt,
    mv_weight_if.voq weight,
    mv_sched_if.voq sched,
    mv_read_if.voq read,
    mv_ecc_link_if.voq ecc_link,
    mv_flush_if.tile flush,
    mv_stats_if.voq stats,
    mv_limit_if.voq limit,
    mv_mark_rand_if.voq mark_rand
);

  if (Index != 0) begin : g_index
    $error("the queue manager netlist serves row 0 of a tile only");
  end

  logic [NumPorts*NumClasses*LenWidth-1:0] class_len;
  logic [NumPorts*NumClasses-1:0] head_change;
  logic [NumPorts*NumClasses*KeyWidth-1:0] class_key;
  logic [NumPorts*LenWidth-1:0] voq_len;

  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
      localparam int Queue = out * NumClasses + cls;
      assign weight.class_len[out][cls] = class_len[Queue*LenWidth+:LenWidth];
      assign weight.head_change[out][cls] = head_change[Queue];
      assign class_key[Queue*KeyWidth+:KeyWidth] = weight.class_key[out][cls];
    end
    assign sched.voq_len[Index][out] = voq_len[out*LenWidth+:LenWidth];
  end

  mv_voq_pnr_top u_netlist (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_start        (slot.slot_start),
      .phase             (slot.phase),
      .slot_count        (slot.slot_count),
      .cfg_active        (cfg.active),
      .out_active        (cfg.out_active),
      .enq_valid         (voq_enq.valid),
      .enq_ptr           (voq_enq.ptr),
      .enq_class         (voq_enq.cls),
      .enq_bitmap        (voq_enq.bitmap),
      .dec_valid         (refcnt.dec_valid),
      .dec_ptr           (refcnt.dec_ptr),
      .dec_count         (refcnt.dec_count),
      .flush_valid       (refcnt.flush_valid),
      .flush_ptr         (refcnt.flush_ptr),
      .class_len         (class_len),
      .head_change       (head_change),
      .class_key         (class_key),
      .voq_len           (voq_len),
      .ext_cand          (sched.ext_cand[Index]),
      .match_valid       (sched.match_valid[Index]),
      .match_out         (sched.match_out[Index]),
      .commit_valid      (sched.commit_valid[Index]),
      .commit_bitmap     (sched.commit_bitmap[Index]),
      .read_valid        (read.valid),
      .read_ptr          (read.ptr),
      .read_mark         (read.mark),
      .link_sbe_count    (ecc_link.sbe_count),
      .link_dbe          (ecc_link.dbe),
      .link_dbe_addr     (ecc_link.dbe_addr),
      .link_fenced       (ecc_link.fenced),
      .link_inject_valid (ecc_link.inject_valid),
      .link_inject_double(ecc_link.inject_double),
      .flushing          (flush.flushing),
      .tile_busy         (flush.tile_busy[Index]),
      .stats_flushed     (stats.flushed[Index]),
      .stats_flush_class (stats.flush_class[Index]),
      .stats_flush_count (stats.flush_count[Index]),
      .at_limit          (limit.at_limit)
  );

endmodule
