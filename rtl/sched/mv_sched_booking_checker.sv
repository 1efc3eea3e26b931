module mv_sched_booking_checker
  import mv_pkg::*;
#(
    parameter int StepBits = 5
) (
    input logic clk,
    input logic rst_n,
    input phase_t phase,
    input logic [EngineIdWidth-1:0] next_engine,
    input logic [NumEngines-1:0] busy,
    input logic [StepBits-1:0] step[NumEngines],
    input logic [NumEngines-1:0] commit_select,
    input port_mask_t engine_reserve[NumEngines][NumPorts],
    input port_mask_t engine_reserve_out[NumEngines],
    input port_mask_t engine_matched[NumEngines],
    input port_mask_t own[NumPorts],
    input port_t engine_match_out[NumEngines][NumPorts],
    input pend_t pend[NumPorts][NumPorts],
    input pend_t pend_out[NumPorts],
    input credit_t credit[NumPorts],
    input port_mask_t match_valid,
    input port_t match_out[NumPorts],
    input port_mask_t ext_cand[NumPorts],
    input port_mask_t commit_valid,
    input port_mask_t commit_bitmap[NumPorts],
    input port_mask_t src_valid,
    input len_t voq_len[NumPorts][NumPorts]
);

  // age of every engine in slots since its snapshot, and cycles since the last snapshot
  int since;
  int engine_age[NumEngines];

  always_comb begin
    since = (int'(phase) - PhSnapshot - 1 + SlotCycles) % SlotCycles + 1;
    for (int engine = 0; engine < NumEngines; engine++) begin
      engine_age[engine] = (int'(next_engine) - 1 - engine + NumEngines) % NumEngines;
    end
  end

  // engines in flight run at their own fixed distance from the slot phase
  logic engine_timing;

  always_comb begin
    engine_timing = int'(next_engine) < NumEngines;
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (busy[engine] && (int'(step[engine]) != since + engine_age[engine] * SlotCycles
          || (engine_age[engine] == NumEngines - 1 && int'(phase) == PhSnapshot))) begin
        engine_timing = 1'b0;
      end
      if (commit_select[engine] && engine_age[engine] != NumEngines - 1) engine_timing = 1'b0;
    end
  end

  // pend counts the reservations of the engines in flight, per VOQ and per output
  logic pend_exact;
  logic pend_out_exact;

  always_comb begin
    pend_exact = 1'b1;
    pend_out_exact = 1'b1;
    for (int out = 0; out < NumPorts; out++) begin
      int holders_out;
      holders_out = 0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        holders_out += int'(busy[engine] && engine_reserve_out[engine][out]);
      end
      if (int'(pend_out[out]) != holders_out) pend_out_exact = 1'b0;
      for (int in = 0; in < NumPorts; in++) begin
        int holders;
        holders = 0;
        for (int engine = 0; engine < NumEngines; engine++) begin
          holders += int'(busy[engine] && engine_reserve[engine][in][out]);
        end
        if (int'(pend[in][out]) != holders) pend_exact = 1'b0;
      end
    end
  end

  // matched outputs of every engine, read from the engines themselves
  port_mask_t engine_out_matched[NumEngines];

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine_view
    assign engine_out_matched[engine] = g_engine[engine].u_engine.out_matched;
  end

  // a match of an engine in flight is reserved and no other input holds its output
  logic engine_matches;

  always_comb begin
    engine_matches = 1'b1;
    for (int engine = 0; engine < NumEngines; engine++) begin
      port_mask_t outputs_taken;
      outputs_taken = '0;
      for (int in = 0; in < NumPorts; in++) begin
        if (engine_matched[engine][in]) begin
          outputs_taken = outputs_taken | (port_mask_t'(1) << engine_match_out[engine][in]);
        end
      end
      if (busy[engine] && outputs_taken != engine_out_matched[engine]) engine_matches = 1'b0;
      for (int in = 0; in < NumPorts; in++) begin
        if (busy[engine] && (engine_reserve[engine][in] & ~engine_reserve_out[engine]) != '0) begin
          engine_matches = 1'b0;
        end
        if (busy[engine] && engine_matched[engine][in]) begin
          if (!engine_reserve[engine][in][engine_match_out[engine][in]]) engine_matches = 1'b0;
          for (int other = 0; other < in; other++) begin
            if (engine_matched[engine][other]
                && engine_match_out[engine][other] == engine_match_out[engine][in]) begin
              engine_matches = 1'b0;
            end
          end
        end
      end
    end
  end

  // credits never fall below the outputs reserved by the engines in flight
  logic credit_cover;

  always_comb begin
    credit_cover = 1'b1;
    for (int out = 0; out < NumPorts; out++) begin
      if (int'(credit[out]) > EgressCells || credit[out] < credit_t'(pend_out[out])) begin
        credit_cover = 1'b0;
      end
    end
  end

  // One cell per output and per input. The matched VOQ of a commit is one
  // that the committing engine reserved at its snapshot, and an extension
  // VOQ holds a cell beyond those reserved by the other engines in flight.
  // That the VOQ still holds the cell depends on the queue manager, so the
  // formal harness checks it against its own lengths.
  logic output_once;
  logic input_once;
  logic commit_reserved;
  logic within_credit;

  always_comb begin
    output_once = 1'b1;
    input_once = 1'b1;
    commit_reserved = 1'b1;
    within_credit = 1'b1;
    for (int out = 0; out < NumPorts; out++) begin
      int takers;
      takers = 0;
      for (int in = 0; in < NumPorts; in++) begin
        takers += int'(commit_bitmap[in][out]);
        if (commit_bitmap[in][out]) begin
          if (port_t'(out) == match_out[in] ? !own[in][out]
              : voq_len[in][out] <= len_t'(pend[in][out]) - len_t'(own[in][out])) begin
            commit_reserved = 1'b0;
          end
        end
      end
      if (takers > 1 || (takers == 1) != src_valid[out]) output_once = 1'b0;
      if (src_valid[out] && credit[out] == '0) within_credit = 1'b0;
    end
    for (int in = 0; in < NumPorts; in++) begin
      port_mask_t primary;
      primary = port_mask_t'(1) << match_out[in];
      if (commit_bitmap[in] != '0 && !(commit_valid[in] && match_valid[in])) input_once = 1'b0;
      if ((commit_bitmap[in] & ~primary & ~ext_cand[in]) != '0) input_once = 1'b0;
    end
  end

  // immediate forms, also taken by the formal flow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_output_once : assert (output_once);
      a_input_once : assert (input_once);
      a_reserved : assert (commit_reserved);
      a_within_credit : assert (within_credit);
      a_engine_timing : assert (engine_timing);
      a_pend_exact : assert (pend_exact);
      a_pend_out_exact : assert (pend_out_exact);
      a_engine_matches : assert (engine_matches);
      a_credit_cover : assert (credit_cover);
    end
  end

`ifndef SYNTHESIS

  default clocking @(posedge clk);
  endclocking

  a_one_cell_per_output :
  assert property (disable iff (!rst_n) output_once);

  a_one_cell_per_input :
  assert property (disable iff (!rst_n) input_once);

  a_commit_reserved :
  assert property (disable iff (!rst_n) commit_reserved);

  a_commit_within_credit :
  assert property (disable iff (!rst_n) within_credit);

  a_engines_in_step :
  assert property (disable iff (!rst_n) engine_timing);

  a_pend_counts_engines :
  assert property (disable iff (!rst_n) pend_exact && pend_out_exact);

  a_matches_reserved :
  assert property (disable iff (!rst_n) engine_matches);

  a_credit_covers_pend :
  assert property (disable iff (!rst_n) credit_cover);

`endif

endmodule

bind mv_scheduler mv_sched_booking_checker #(
    .StepBits(StepBits)
) u_sched_booking_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .phase             (slot.phase),
    .next_engine       (next_engine),
    .busy              (busy),
    .step              (step),
    .commit_select     (commit_select),
    .engine_reserve    (engine_reserve),
    .engine_reserve_out(engine_reserve_out),
    .engine_matched    (engine_matched),
    .engine_match_out  (engine_match_out),
    .own               (own),
    .pend              (pend),
    .pend_out          (pend_out),
    .credit            (out_credit),
    .match_valid       (match_valid_q),
    .match_out         (match_out_q),
    .ext_cand          (ext_cand_q),
    .commit_valid      (commit_valid),
    .commit_bitmap     (commit_bitmap),
    .src_valid         (src_valid),
    .voq_len           (sched.voq_len)
);
