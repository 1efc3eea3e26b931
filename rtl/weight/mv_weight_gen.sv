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

  // voq key, the largest key among the non-empty classes, as a tree of pairs
  localparam int TreeLevels = $clog2(NumClasses);
  localparam int CompareWidth = 1 << $clog2(KeyWidth);

  // the comparison is a prefix tree over bit pairs, because a ripple
  // comparison in each of the three levels does not fit the cycle
  function automatic key_t larger(input key_t first, input key_t second);
    logic [CompareWidth-1:0] above;
    logic [CompareWidth-1:0] same;
    above = '0;
    same = '1;
    above[KeyWidth-1:0] = second & ~first;
    same[KeyWidth-1:0] = ~(second ^ first);
    for (int width = CompareWidth / 2; width >= 1; width = width / 2) begin
      for (int pair = 0; pair < width; pair++) begin
        above[pair] = above[2*pair+1] || (same[2*pair+1] && above[2*pair]);
        same[pair]  = same[2*pair+1] && same[2*pair];
      end
    end
    return above[0] ? second : first;
  endfunction

  for (genvar output_index = 0; output_index < NumPorts; output_index++) begin : g_voq
    key_t level[TreeLevels+1][NumClasses];
    key_t voq_key_q;

    always_comb begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        level[0][class_index] = (weight.class_len[output_index][class_index] != '0) ?
            weight.class_key[output_index][class_index] : '0;
      end
      for (int depth = 0; depth < TreeLevels; depth++) begin
        level[depth+1] = '{default: '0};
        for (int pair = 0; pair < (NumClasses >> (depth + 1)); pair++) begin
          level[depth+1][pair] = larger(level[depth][2*pair], level[depth][2*pair+1]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        voq_key_q <= '0;
      end else begin
        voq_key_q <= level[TreeLevels][0];
      end
    end

    assign sched.voq_key[Index][output_index] = voq_key_q;
  end

endmodule
