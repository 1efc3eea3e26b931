module mv_stats_checker
  import mv_pkg::*;
#(
    parameter int Slots = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [Slots-1:0] visit_q,
    input logic read_req,
    input logic read_pending_q,
    input logic read_valid,
    input logic clear_req,
    input logic clear_busy,
    input port_mask_t served,
    input class_t out_class[NumPorts],
    input port_mask_t marked,
    input class_t mark_class[NumPorts]
);

  // a read is answered within one round plus the write stage
  localparam int ReadLimit = Slots + 3;
  // a clear waits for the current round to end and then sweeps one round
  localparam int ClearLimit = 2 * Slots + 3;

  int read_wait_q;
  int clear_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || read_valid) read_wait_q <= 0;
    else if (read_req || read_pending_q) read_wait_q <= read_wait_q + 1;
    if (!rst_n || !clear_busy || clear_req) clear_wait_q <= 0;
    else clear_wait_q <= clear_wait_q + 1;
  end

  a_visit_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(visit_q))
  else $error("stats: drain visit is not one-hot");

  a_read_not_stacked :
  assert property (@(posedge clk) disable iff (!rst_n) read_req |-> !read_pending_q)
  else $error("stats: read request while a read is pending");

  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait_q <= ReadLimit)
  else $error("stats: read not answered within %0d cycles", ReadLimit);

  a_clear_bound :
  assert property (@(posedge clk) disable iff (!rst_n) clear_wait_q <= ClearLimit)
  else $error("stats: clear still running after %0d cycles", ClearLimit);

  // a marked copy counts as served in the same cycle
  logic marked_unserved;

  always_comb begin
    marked_unserved = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (marked[p] && !(served[p] && mark_class[p] == out_class[p])) marked_unserved = 1'b1;
    end
  end

  a_marked_served :
  assert property (@(posedge clk) disable iff (!rst_n) !marked_unserved)
  else $error("stats: marked copy without a served copy of its output and class");

endmodule

bind mv_stats mv_stats_checker #(
    .Slots(Slots)
) u_stats_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .visit_q       (visit_q),
    .read_req      (read_req),
    .read_pending_q(read_pending_q),
    .read_valid    (read_valid),
    .clear_req     (clear_req),
    .clear_busy    (clear_busy),
    .served        (stats.served),
    .out_class     (stats.out_class),
    .marked        (stats.marked),
    .mark_class    (stats.mark_class)
);
