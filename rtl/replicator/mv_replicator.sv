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

  // request of this slot, then the one issued in this slot
  logic received_valid_q;
  logic issue_valid_q;
  request_t received_q;
  request_t issue_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      received_valid_q <= 1'b0;
      issue_valid_q <= 1'b0;
    end else if (slot.slot_start) begin
      issue_valid_q <= received_valid_q;
      received_valid_q <= enq_req.valid;
    end else if (enq_req.valid) begin
      received_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_req.valid) begin
      received_q.kind <= enq_req.kind;
      received_q.ptr <= enq_req.ptr;
      received_q.cls <= enq_req.cls;
      received_q.bitmap <= enq_req.bitmap;
    end
    if (slot.slot_start) issue_q <= received_q;
  end

  // masking by the enables of the enqueue slot
  logic issue;
  port_mask_t masked;
  logic [$clog2(NumPorts+1)-1:0] fanout;
  logic admit;
  logic admit_empty;
  logic drop;
  logic release_cell;

  assign issue  = issue_valid_q && (slot.phase == phase_t'(PhEnqueue));
  assign masked = issue_q.bitmap & cfg.out_active;

  mv_popcount #(
      .Width(NumPorts)
  ) u_popcount (
      .bits (masked),
      .count(fanout)
  );

  assign admit = issue && (issue_q.kind == EnqAdmit) && (masked != '0);
  assign admit_empty = issue && (issue_q.kind == EnqAdmit) && (masked == '0);
  assign drop = issue && (issue_q.kind == EnqDrop);
  assign release_cell = admit_empty || (issue && (issue_q.kind == EnqRelease));

  // queue append
  assign voq_enq.valid = admit;
  assign voq_enq.ptr = issue_q.ptr;
  assign voq_enq.cls = issue_q.cls;
  assign voq_enq.bitmap = masked;

  // reference count
  assign refcnt.init_valid = admit;
  assign refcnt.init_ptr = issue_q.ptr;
  assign refcnt.init_count = refcount_t'(fanout);
  assign refcnt.release_valid = release_cell;
  assign refcnt.release_ptr = issue_q.ptr;

  // offered arrival for the rate estimates
  assign arrival.valid = admit || drop;
  assign arrival.dropped = drop;
  assign arrival.cls = issue_q.cls;
  assign arrival.bitmap = masked;

  // statistics of this input
  assign stats.accepted[Index] = admit;
  assign stats.dropped[Index] = drop || admit_empty;
  assign stats.in_class[Index] = issue_q.cls;

endmodule
