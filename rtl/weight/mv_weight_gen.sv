module mv_weight_gen
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_arrival_if.weight arrival,
    mv_weight_if.weight weight,
    mv_sched_if.weight sched
);

  localparam int LaneOutputs = (NumPorts < 8) ? NumPorts : 8;
  localparam int NumLanes = (NumPorts + LaneOutputs - 1) / LaneOutputs;

  // lanes of up to eight outputs by eight classes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int FirstOutput = lane * LaneOutputs;

    logic [LaneOutputs-1:0][NumClasses-1:0] head_change;
    len_t class_len[LaneOutputs][NumClasses];
    key_t class_key[LaneOutputs][NumClasses];

    always_comb begin
      for (int output_index = 0; output_index < LaneOutputs; output_index++) begin
        head_change[output_index] = weight.head_change[FirstOutput+output_index];
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          class_len[output_index][class_index] = weight.class_len[FirstOutput+output_index][class_index];
        end
      end
    end

    mv_weight_lane #(
        .Outputs(LaneOutputs)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .phase          (slot.phase),
        .slot_count     (slot.slot_count),
        .rate_shift     (cfg.active.rate_shift),
        .length_ceiling (cfg.active.length_ceiling),
        .rate_floor     (cfg.active.rate_floor),
        .age_limit      (cfg.active.age_limit),
        .class_tier     (cfg.active.class_tier),
        .arrival_valid  (arrival.valid),
        .arrival_dropped(arrival.dropped),
        .arrival_class  (arrival.cls),
        .arrival_bitmap (arrival.bitmap[FirstOutput+:LaneOutputs]),
        .head_change    (head_change),
        .class_len      (class_len),
        .class_key      (class_key)
    );

    for (genvar output_index = 0; output_index < LaneOutputs; output_index++) begin : g_output
      for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_class
        assign weight.class_key[FirstOutput+output_index][class_index] =
            class_key[output_index][class_index];
      end
    end
  end

  // voq key, the largest key among the non-empty classes
  //
  // Every pair of keys is compared ahead of the class lengths, which arrive
  // late from the queue manager, so a length only gates the selection.
  // Classes with equal keys may both be selected, and their OR is the same key.
  for (genvar output_index = 0; output_index < NumPorts; output_index++) begin : g_voq
    logic [NumClasses-1:0] nonempty;
    logic [NumClasses-1:0] covers[NumClasses];
    logic [NumClasses-1:0] selected;
    key_t voq_key_d;
    key_t voq_key_q;

    always_comb begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        nonempty[class_index] = (weight.class_len[output_index][class_index] != '0);
      end

      // pairwise order of the keys, one comparison per pair
      for (int row = 0; row < NumClasses; row++) begin
        covers[row][row] = 1'b1;
        for (int column = row + 1; column < NumClasses; column++) begin
          covers[row][column] =
              !(weight.class_key[output_index][column] > weight.class_key[output_index][row]);
          covers[column][row] =
              !covers[row][column] ||
              (weight.class_key[output_index][column] == weight.class_key[output_index][row]);
        end
      end

      // a class is selected when no other non-empty class has a larger key
      for (int row = 0; row < NumClasses; row++) begin
        selected[row] = nonempty[row] && ((covers[row] | ~nonempty) == '1);
      end

      voq_key_d = '0;
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        voq_key_d = voq_key_d |
            (selected[class_index] ? weight.class_key[output_index][class_index] : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        voq_key_q <= '0;
      end else begin
        voq_key_q <= voq_key_d;
      end
    end

    assign sched.voq_key[Index][output_index] = voq_key_q;
  end

endmodule
