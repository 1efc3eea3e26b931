module mv_egress_drr_checker
  import mv_pkg::*;
#(
    parameter int DeficitWidth = 16,
    // seven steps that add whole rounds and seven turns that reach no head cell
    parameter int PickBound = 14
) (
    input logic clk,
    input logic rst_n,
    input logic [NumClasses-1:0][TierWidth-1:0] class_tier,
    input logic [NumClasses-1:0][QuantumWidth-1:0] quantum,
    input logic [NumClasses-1:0] waiting,
    input logic [NumClasses-1:0][PayloadLenWidth-1:0] head_len,
    input logic [DeficitWidth-1:0] deficit_q[NumClasses],
    input logic current_fits,
    input logic clear,
    input logic enable,
    input logic charge,
    input class_t charge_class,
    input logic pick_valid,
    input class_t pick_class
);

  // enabled cycles without a pick since the set of waiting classes last changed
  int unsigned idle_steps;
  logic [NumClasses-1:0] waiting_q;

  always_ff @(posedge clk) begin
    waiting_q <= waiting;
    if (!rst_n || clear || charge || pick_valid || waiting != waiting_q) idle_steps <= 0;
    else if (enable && waiting != '0) idle_steps <= idle_steps + 1;
  end

  a_pick_bound :
  assert property (@(posedge clk) disable iff (!rst_n) idle_steps <= PickBound)
  else $error("egress drr: %0d enabled cycles without a pick", idle_steps);

  // highest waiting tier, computed independently
  tier_t top;
  logic [DeficitWidth:0] available;
  logic [DeficitWidth:0] headroom[NumClasses];

  always_comb begin
    top = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (waiting[c] && class_tier[c] > top) top = class_tier[c];
    end
    available = {1'b0, deficit_q[pick_class]} + (current_fits ? '0 : (DeficitWidth + 1)'(quantum[pick_class]));
    for (int c = 0; c < NumClasses; c++) begin
      headroom[c] = {1'b0, deficit_q[c]} + (DeficitWidth + 1)'(quantum[c]);
    end
  end

  a_strict_tier :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> class_tier[pick_class] == top)
  else $error("egress drr: pick below the highest waiting tier");

  a_pick_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> available >= (DeficitWidth + 1)'(head_len[pick_class]))
  else $error("egress drr: head cell longer than the deficit");

  a_charge_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) charge && !clear |-> waiting[charge_class])
  else $error("egress drr: charge for an empty class");

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    a_deficit_range :
    assert property (@(posedge clk) disable iff (!rst_n) !headroom[c][DeficitWidth])
    else $error("egress drr: deficit of class %0d out of range", c);

    a_idle_class_no_deficit :
    assert property (@(posedge clk) disable iff (!rst_n) !waiting[c] |-> deficit_q[c] == '0)
    else $error("egress drr: empty class %0d keeps a deficit", c);
  end

endmodule

bind mv_egress_drr mv_egress_drr_checker #(
    .DeficitWidth(DeficitWidth)
) u_drr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .class_tier  (class_tier),
    .quantum     (quantum),
    .waiting     (waiting),
    .head_len    (head_len),
    .deficit_q   (deficit_q),
    .current_fits(current_fits),
    .clear       (clear),
    .enable      (enable),
    .charge      (charge),
    .charge_class(charge_class),
    .pick_valid  (pick_valid),
    .pick_class  (pick_class)
);
