module mv_replicator_checker
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input phase_t phase,
    input logic request_valid,
    input logic pending_valid,
    input port_mask_t out_enable,
    input logic enq_valid,
    input port_mask_t enq_bitmap,
    input logic init_valid,
    input refcount_t init_count,
    input logic release_valid,
    input logic arrival_valid,
    input port_mask_t arrival_bitmap,
    input logic issue,
    input logic admit_empty,
    input port_mask_t pending_bitmap
);

  // a request never replaces one that has not been issued
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && pending_valid |-> phase == phase_t'(PhEnqueue))
  else $error("second enqueue request before the enqueue phase");

  // enqueue only in its phase, never empty, never to a disabled output
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> phase == phase_t'(PhEnqueue) && enq_bitmap != '0)
  else $error("enqueue out of phase or with an empty bitmap");

  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> (enq_bitmap & ~out_enable) == '0)
  else $error("enqueue to a disabled output");

  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_valid |-> (arrival_bitmap & ~out_enable) == '0)
  else $error("arrival reported for a disabled output");

  // reference count from the enqueued bitmap
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> enq_valid && init_count == refcount_t'($countones(
      enq_bitmap
  )))
  else $error("reference count differs from the enqueue fanout");

  assert property (@(posedge clk) disable iff (!rst_n) !(init_valid && release_valid))
  else $error("one cell both queued and released");

  // a multicast cell whose every destination is out of service
  c_multicast_empty_set :
  cover property (@(posedge clk) disable iff (!rst_n) admit_empty && $countones(
      pending_bitmap
  ) > 1);

  // a copy dropped or kept by an enable that changed at the start of the enqueue slot
  port_mask_t enable_before_q;

  always_ff @(posedge clk) begin
    if (!rst_n) enable_before_q <= '1;
    else if (phase == phase_t'(PhEnqueue)) enable_before_q <= out_enable;
  end

  c_enqueue_output_left :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && (pending_bitmap & enable_before_q & ~out_enable) != '0);

  c_enqueue_output_joined :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && (pending_bitmap & ~enable_before_q & out_enable) != '0);

endmodule

bind mv_replicator mv_replicator_checker u_replicator_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (slot.phase),
    .request_valid (enq_req.valid),
    .pending_valid (pending_valid_q),
    .out_enable    (cfg.out_active),
    .enq_valid     (voq_enq.valid),
    .enq_bitmap    (voq_enq.bitmap),
    .init_valid    (refcnt.init_valid),
    .init_count    (refcnt.init_count),
    .release_valid (refcnt.release_valid),
    .arrival_valid (arrival.valid),
    .arrival_bitmap(arrival.bitmap),
    .issue         (issue),
    .admit_empty   (admit_empty),
    .pending_bitmap(pending_q.bitmap)
);
