module mv_replicator
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_enq_req_if.replicator enq_req,
    mv_voq_enq_if.replicator voq_enq,
    mv_refcnt_if.replicator refcnt,
    mv_arrival_if.replicator arrival,
    mv_stats_if.replicator stats
);

  typedef struct packed {
    enq_kind_e kind;
    ptr_t ptr;
    class_t cls;
    port_mask_t bitmap;
  } request_t;

  // request waiting for the next enqueue phase
  logic pending_valid_q;
  request_t pending_q;
  logic issue;

  assign issue = pending_valid_q && (slot.phase == phase_t'(PhEnqueue));

  always_ff @(posedge clk) begin
    if (!rst_n) pending_valid_q <= 1'b0;
    else if (enq_req.valid) pending_valid_q <= 1'b1;
    else if (issue) pending_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (enq_req.valid) begin
      pending_q.kind <= enq_req.kind;
      pending_q.ptr <= enq_req.ptr;
      pending_q.cls <= enq_req.cls;
      pending_q.bitmap <= enq_req.bitmap;
    end
  end

  // masking by the enables of the enqueue slot
  port_mask_t masked;
  logic [$clog2(NumPorts+1)-1:0] fanout;
  logic admit;
  logic admit_empty;
  logic drop;

  assign masked = pending_q.bitmap & cfg.out_active;

  mv_popcount #(
      .Width(NumPorts)
  ) u_popcount (
      .bits (masked),
      .count(fanout)
  );

  assign admit = issue && (pending_q.kind == EnqAdmit) && (masked != '0);
  assign admit_empty = issue && (pending_q.kind == EnqAdmit) && (masked == '0);
  assign drop = issue && (pending_q.kind == EnqDrop);

  // queue append
  assign voq_enq.valid = admit;
  assign voq_enq.ptr = pending_q.ptr;
  assign voq_enq.cls = pending_q.cls;
  assign voq_enq.bitmap = masked;

  // reference count
  assign refcnt.init_valid = admit;
  assign refcnt.init_ptr = pending_q.ptr;
  assign refcnt.init_count = refcount_t'(fanout);
  assign refcnt.release_valid = admit_empty;
  assign refcnt.release_ptr = pending_q.ptr;

  // offered arrival for the rate estimates
  assign arrival.valid = admit || drop;
  assign arrival.dropped = drop;
  assign arrival.cls = pending_q.cls;
  assign arrival.bitmap = masked;

  // statistics of this input
  assign stats.accepted[Index] = admit;
  assign stats.dropped[Index] = drop || admit_empty;
  assign stats.in_class[Index] = pending_q.cls;

endmodule
