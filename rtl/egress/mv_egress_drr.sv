module mv_egress_drr
  import mv_pkg::*;
#(
    parameter int DeficitWidth = QuantumWidth + 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NumClasses-1:0][TierWidth-1:0] class_tier,
    input logic [NumClasses-1:0][QuantumWidth-1:0] quantum,
    input logic [NumClasses-1:0] waiting,
    input logic [NumClasses-1:0] single,
    input logic [NumClasses-1:0][PayloadLenWidth-1:0] head_len,
    input logic clear,
    input logic enable,
    input logic charge,
    input class_t charge_class,
    input logic charge_open,
    input logic [DeficitWidth-1:0] charge_rest,
    output logic pick_valid,
    output class_t pick_class,
    output logic pick_open,
    output logic [DeficitWidth-1:0] pick_rest
);

  localparam int NumTiers = 2 ** TierWidth;

  typedef logic [DeficitWidth-1:0] deficit_t;
  typedef logic [DeficitWidth:0] spare_t;

  deficit_t deficit_q[NumClasses];
  logic [NumTiers-1:0] open_q;
  class_t last_q[NumTiers];

  // fit tests for every class in parallel
  spare_t spare[NumClasses];
  deficit_t topped[NumClasses];
  spare_t topped_spare[NumClasses];
  logic [NumClasses-1:0] fit_open;
  logic [NumClasses-1:0] fit_new;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      spare[c] = {1'b0, deficit_q[c]} - spare_t'(head_len[c]);
      topped[c] = deficit_q[c] + deficit_t'(quantum[c]);
      topped_spare[c] = {1'b0, deficit_q[c]} + spare_t'(quantum[c]) - spare_t'(head_len[c]);
      fit_open[c] = !spare[c][DeficitWidth];
      fit_new[c] = !topped_spare[c][DeficitWidth];
    end
  end

  // highest tier with a waiting class
  logic [NumTiers-1:0] tier_waiting;
  tier_t top;
  logic [NumClasses-1:0] in_top;

  always_comb begin
    tier_waiting = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (waiting[c]) tier_waiting[class_tier[c]] = 1'b1;
    end
    top = '0;
    for (int t = 0; t < NumTiers; t++) begin
      if (tier_waiting[t]) top = tier_t'(t);
    end
    for (int c = 0; c < NumClasses; c++) begin
      in_top[c] = waiting[c] && (class_tier[c] == top);
    end
  end

  // whole rounds of the top tier in which no class reaches its head cell are added in one step,
  // up to 2**(SkipSteps-1) rounds at a time, so that a quantum of one byte reaches a full head
  // cell in at most seven steps
  localparam int SkipSteps = 8;
  localparam int SkipWidth = DeficitWidth + SkipSteps;

  typedef logic [SkipWidth-1:0] reach_t;

  reach_t reach[NumClasses][SkipSteps];
  logic [SkipSteps-1:0] short_after;
  logic [$clog2(SkipSteps)-1:0] skip_shift;

  // the sums of the fit tests are also the new deficits, so a skip step only selects one
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int j = 0; j < SkipSteps; j++) begin
        reach[c][j] = reach_t'(deficit_q[c]) + (reach_t'(quantum[c]) << j);
      end
    end
    for (int j = 0; j < SkipSteps; j++) begin
      short_after[j] = 1'b1;
      for (int c = 0; c < NumClasses; c++) begin
        if (in_top[c] && reach_t'(head_len[c]) <= reach[c][j]) short_after[j] = 1'b0;
      end
    end
    skip_shift = '0;
    for (int j = 1; j < SkipSteps; j++) begin
      if (short_after[j]) skip_shift = ($clog2(SkipSteps))'(j);
    end
  end

  // open turn or the next class after it
  class_t current;
  logic   current_fits;
  logic   next_valid;
  class_t next;
  logic   step;
  logic   skip;
  logic   pass;

  assign current = last_q[top];
  assign current_fits = open_q[top] && in_top[current] && fit_open[current];

  mv_rr_arb #(
      .Width(NumClasses)
  ) u_turn_arb (
      .request    (in_top),
      .start      (current + class_t'(1)),
      .grant_valid(next_valid),
      .grant_index(next)
  );

  assign pick_valid = next_valid && (current_fits || fit_new[next]);
  assign pick_class = current_fits ? current : next;
  assign pick_open = current_fits;
  assign pick_rest = current_fits ? spare[current][DeficitWidth-1:0] :
      topped_spare[next][DeficitWidth-1:0];

  // a pick has no side effect until the egress charges it, so it follows every change of the
  // waiting classes, turns that reach no head cell advance only while a cell is due
  assign step = enable && !clear && next_valid && !current_fits && !charge;
  assign skip = step && short_after[0];
  assign pass = step && !short_after[0];

  tier_t charge_tier;

  assign charge_tier = class_tier[charge_class];

  // the skip sum arrives last, so its select comes first
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      if (!rst_n) deficit_q[c] <= '0;
      else if (skip && in_top[c]) deficit_q[c] <= reach[c][skip_shift][DeficitWidth-1:0];
      else if (clear) deficit_q[c] <= '0;
      // the remainder was worked out when the cell was taken, so a quantum applied since then
      // cannot take the deficit below zero
      else if (charge && charge_class == class_t'(c)) deficit_q[c] <= single[c] ? '0 : charge_rest;
      else if (pass && next == class_t'(c) && !fit_new[c]) deficit_q[c] <= topped[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_q <= '0;
      for (int t = 0; t < NumTiers; t++) last_q[t] <= class_t'(NumClasses - 1);
    end else if (charge) begin
      if (!charge_open) last_q[charge_tier] <= charge_class;
      open_q[charge_tier] <= !single[charge_class];
    end else if (skip) begin
      open_q[top] <= 1'b0;
    end else if (pass && !fit_new[next]) begin
      // the quantum alone does not reach the head cell, so the turn ends at once
      last_q[top] <= next;
      open_q[top] <= 1'b0;
    end
  end

endmodule
