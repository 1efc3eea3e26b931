module mv_mark_rng
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_mark_rand_if.rng mark_rand
);

  if (MarkRandWidth * NumPorts > MarkLfsrDegree) begin : g_width
    $error("mv_mark_rng needs a state bit for every bit of the random numbers");
  end

  // the state of slot s is loaded at the edge that ends the last cycle of slot s - 1
  logic slot_end;
  mark_state_t state_q;

  assign slot_end = (slot.phase == phase_t'(SlotCycles - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) state_q <= mark_seed();
    else if (slot_end) state_q <= mark_advance(state_q);
  end

  for (genvar j = 0; j < NumPorts; j++) begin : g_out
    assign mark_rand.value[j] = state_q[MarkRandWidth*j+:MarkRandWidth];
  end

endmodule
