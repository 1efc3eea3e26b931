module mv_voq_pnr_top
  import mv_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           slot_start,
    input  phase_t                                         phase,
    input  slot_count_t                                    slot_count,
    input  cfg_t                                           cfg_active,
    input  port_mask_t                                     out_active,
    input  logic                                           enq_valid,
    input  ptr_t                                           enq_ptr,
    input  class_t                                         enq_class,
    input  port_mask_t                                     enq_bitmap,
    output logic                                           dec_valid,
    output ptr_t                                           dec_ptr,
    output refcount_t                                      dec_count,
    output logic                                           flush_valid,
    output ptr_t                                           flush_ptr,
    output logic        [NumPorts*NumClasses*LenWidth-1:0] class_len,
    output logic        [         NumPorts*NumClasses-1:0] head_change,
    input  logic        [NumPorts*NumClasses*KeyWidth-1:0] class_key,
    output logic        [           NumPorts*LenWidth-1:0] voq_len,
    output port_mask_t                                     ext_cand,
    input  logic                                           match_valid,
    input  port_t                                          match_out,
    input  logic                                           commit_valid,
    input  port_mask_t                                     commit_bitmap,
    output logic                                           read_valid,
    output ptr_t                                           read_ptr,
    output port_mask_t                                     read_mark,
    output sbe_count_t                                     link_sbe_count,
    output logic                                           link_dbe,
    output ptr_t                                           link_dbe_addr,
    input  logic                                           link_fenced,
    input  logic                                           link_inject_valid,
    input  logic                                           link_inject_double,
    input  port_mask_t                                     flushing,
    output port_mask_t                                     tile_busy,
    output logic                                           stats_flushed,
    output class_t                                         stats_flush_class,
    output len_t                                           stats_flush_count,
    input  logic        [                  NumClasses-1:0] at_limit
);

  localparam int Row = 0;

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_sched_if sched ();
  mv_flush_if flush ();
  mv_stats_if stats ();
  mv_voq_enq_if voq_enq ();
  mv_refcnt_if refcnt ();
  mv_weight_if weight ();
  mv_read_if read ();
  mv_ecc_link_if ecc_link ();
  mv_limit_if limit ();
  mv_mark_rand_if mark_rand ();

  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign cfg.active = cfg_active;
  assign cfg.out_active = out_active;

  assign voq_enq.valid = enq_valid;
  assign voq_enq.ptr = enq_ptr;
  assign voq_enq.cls = enq_class;
  assign voq_enq.bitmap = enq_bitmap;

  assign dec_valid = refcnt.dec_valid;
  assign dec_ptr = refcnt.dec_ptr;
  assign dec_count = refcnt.dec_count;
  assign flush_valid = refcnt.flush_valid;
  assign flush_ptr = refcnt.flush_ptr;

  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
      localparam int Queue = out * NumClasses + cls;
      assign class_len[Queue*LenWidth+:LenWidth] = weight.class_len[out][cls];
      assign head_change[Queue] = weight.head_change[out][cls];
      assign weight.class_key[out][cls] = class_key[Queue*KeyWidth+:KeyWidth];
    end
    assign voq_len[out*LenWidth+:LenWidth] = sched.voq_len[Row][out];
  end

  // the scheduler's match and commit reach every row, as in the tile
  assign ext_cand = sched.ext_cand[Row];
  assign sched.match_valid = port_mask_t'(match_valid);
  assign sched.match_out = '{default: match_out};
  assign sched.commit_valid = port_mask_t'(commit_valid);
  assign sched.commit_bitmap = '{default: commit_bitmap};

  assign read_valid = read.valid;
  assign read_ptr = read.ptr;
  assign read_mark = read.mark;

  assign limit.at_limit = at_limit;

  assign link_sbe_count = ecc_link.sbe_count;
  assign link_dbe = ecc_link.dbe;
  assign link_dbe_addr = ecc_link.dbe_addr;
  assign ecc_link.fenced = link_fenced;
  assign ecc_link.inject_valid = link_inject_valid;
  assign ecc_link.inject_double = link_inject_double;

  assign flush.flushing = flushing;
  assign tile_busy = flush.tile_busy[Row];

  assign stats_flushed = stats.flushed[Row];
  assign stats_flush_class = stats.flush_class[Row];
  assign stats_flush_count = stats.flush_count[Row];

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

  // the generator of the tile feeds only the queue manager, so the block holds it
  mv_mark_rng u_mark_rng (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot.unit),
      .mark_rand(mark_rand.rng)
  );

endmodule
