module mv_weight_formal
  import mv_pkg::*;
#(
    parameter int Outputs = (NumPorts < 8) ? NumPorts : 8
) (
    input logic clk,
    input logic arrival_valid_any,
    input logic arrival_dropped_any,
    input class_t arrival_class_any,
    input logic [Outputs-1:0] arrival_bitmap_any,
    input logic [Outputs-1:0][NumClasses-1:0] head_change_any
);

  logic rst_n = 1'b0;
  phase_t phase_q = '0;
  slot_count_t slot_count_q = '0;

  // reset in the first cycle only
  always_ff @(posedge clk) rst_n <= 1'b1;

  // slot timing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      slot_count_q <= '0;
    end else begin
      phase_q <= phase_q + phase_t'(1);
      if (phase_q == phase_t'(SlotCycles - 1)) slot_count_q <= slot_count_q + slot_count_t'(1);
    end
  end

  // the replicator reports arrivals in PhEnqueue only
  always_comb begin
    if (rst_n && arrival_valid_any) assume (phase_q == phase_t'(PhEnqueue));
  end

  len_t class_len[Outputs][NumClasses];
  key_t class_key[Outputs][NumClasses];
  tier_t [NumClasses-1:0] class_tier;

  always_comb begin
    for (int output_index = 0; output_index < Outputs; output_index++) begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        class_len[output_index][class_index] = '0;
      end
    end
    for (int class_index = 0; class_index < NumClasses; class_index++) class_tier[class_index] = '0;
  end

  mv_weight_lane #(
      .Outputs(Outputs)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase_q),
      .slot_count     (slot_count_q),
      .rate_shift     (RateShiftWidth'(4)),
      .length_ceiling (CeilingWidth'(8)),
      .rate_floor     (RateWidth'(64)),
      .age_limit      (AgeWidth'(512)),
      .class_tier     (class_tier),
      .arrival_valid  (arrival_valid_any),
      .arrival_dropped(arrival_dropped_any),
      .arrival_class  (arrival_class_any),
      .arrival_bitmap (arrival_bitmap_any),
      .head_change    (head_change_any),
      .class_len      (class_len),
      .class_key      (class_key)
  );

endmodule
