module mv_slot_timer
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.timer slot
);

  phase_t phase_q;
  slot_count_t count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      count_q <= '0;
    end else begin
      phase_q <= phase_q + phase_t'(1);
      if (phase_q == phase_t'(SlotCycles - 1)) count_q <= count_q + slot_count_t'(1);
    end
  end

  assign slot.phase = phase_q;
  assign slot.slot_start = (phase_q == '0);
  assign slot.slot_count = count_q;

endmodule
