module mv_scheduler
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_sched_if.sched sched,
    mv_credit_if.sched credit
);

  // the snapshot follows the commit of its own slot, in the dequeue cycle
  localparam int SnapshotPhase = PhDequeue;
  localparam int StepBits = $clog2(NumEngines * SlotCycles + 1);
  localparam int GrantStep = 1;
  localparam int AcceptStep = GrantStep + ArbStages;
  localparam int UpdateStep = AcceptStep + ArbStages;

  typedef logic [StepBits-1:0] step_t;

  if (ArbStages != 2 || IterationCycles != UpdateStep) begin : g_bad_pipeline
    $error("scheduler arbiters are built with two stages per pass");
  end

  function automatic logic at_step(input step_t step, input int first);
    logic hit;
    hit = 1'b0;
    for (int iteration = 0; iteration < Iterations; iteration++) begin
      if (int'(step) == first + iteration * IterationCycles) hit = 1'b1;
    end
    return hit;
  endfunction

  // phases
  logic at_match;
  logic at_bind;
  logic at_commit;
  logic at_snapshot;

  assign at_match = slot.phase == phase_t'(PhMatch);
  assign at_bind = slot.phase == phase_t'(PhBind);
  assign at_commit = slot.phase == phase_t'(PhCommit);
  assign at_snapshot = slot.phase == phase_t'(SnapshotPhase);

  // engine rotation, the next engine to start is the one committing, and
  // step counts cycles from the snapshot
  logic [EngineIdWidth-1:0] next_engine;
  logic [NumEngines-1:0] busy;
  step_t step[NumEngines];

  logic [NumEngines-1:0] engine_start;
  logic [NumEngines-1:0] commit_select;
  logic [NumEngines-1:0] grant_issue;
  logic [NumEngines-1:0] grant_finish;
  logic [NumEngines-1:0] accept_issue;
  logic [NumEngines-1:0] accept_finish;
  logic [NumEngines-1:0] engine_update;
  logic [NumEngines-1:0] pointer_update;

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      engine_start[engine] = at_snapshot && next_engine == EngineIdWidth'(engine);
      commit_select[engine] = busy[engine] && next_engine == EngineIdWidth'(engine);
      grant_issue[engine] = busy[engine] && at_step(step[engine], GrantStep);
      grant_finish[engine] = busy[engine] && at_step(step[engine], GrantStep + 1);
      accept_issue[engine] = busy[engine] && at_step(step[engine], AcceptStep);
      accept_finish[engine] = busy[engine] && at_step(step[engine], AcceptStep + 1);
      engine_update[engine] = busy[engine] && at_step(step[engine], UpdateStep);
      pointer_update[engine] = busy[engine] && int'(step[engine]) == UpdateStep;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_engine <= '0;
      busy <= '0;
      step <= '{default: '0};
    end else begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (engine_start[engine]) begin
          busy[engine] <= 1'b1;
          step[engine] <= step_t'(1);
        end else if (at_commit && commit_select[engine]) begin
          busy[engine] <= 1'b0;
        end else if (busy[engine]) begin
          step[engine] <= step[engine] + step_t'(1);
        end
      end
      if (at_snapshot) begin
        next_engine <= (next_engine == EngineIdWidth'(NumEngines - 1)) ?
            '0 : next_engine + EngineIdWidth'(1);
      end
    end
  end

  // shared counters and snapshot requests
  port_mask_t request[NumPorts];
  port_mask_t request_out;
  pend_t pend[NumPorts][NumPorts];
  pend_t pend_out[NumPorts];
  credit_t out_credit[NumPorts];
  port_mask_t committed[NumPorts];
  port_mask_t update_drop[NumPorts];
  port_mask_t own[NumPorts];
  port_mask_t own_out;
  port_mask_t served;

  mv_sched_reserve u_reserve (
      .clk          (clk),
      .rst_n        (rst_n),
      .voq_len      (sched.voq_len),
      .fenced       (sched.fenced),
      .out_enable   (cfg.out_active),
      .committed    (committed),
      .snapshot     (at_snapshot),
      .update_drop  (update_drop),
      .commit       (at_commit),
      .own          (own),
      .own_out      (own_out),
      .served       (served),
      .credit_return(credit.credit_return),
      .request      (request),
      .request_out  (request_out),
      .pend         (pend),
      .pend_out     (pend_out),
      .credit       (out_credit)
  );

  // accept results and the mask update they imply
  port_mask_t accept_valid;
  port_t accept_out[NumPorts];
  port_mask_t accepted_pair[NumPorts];
  port_mask_t out_new;
  port_t out_new_in[NumPorts];
  port_mask_t drop[NumPorts];

  always_comb begin
    out_new = '0;
    out_new_in = '{default: '0};
    for (int in = 0; in < NumPorts; in++) begin
      for (int out = 0; out < NumPorts; out++) begin
        accepted_pair[in][out] = accept_valid[in] && accept_out[in] == port_t'(out);
        if (accepted_pair[in][out]) out_new_in[out] = out_new_in[out] | port_t'(in);
      end
      out_new = out_new | accepted_pair[in];
    end
    for (int in = 0; in < NumPorts; in++) drop[in] = out_new & ~accepted_pair[in];
  end

  // engines
  port_mask_t engine_reserve[NumEngines][NumPorts];
  port_mask_t engine_reserve_out[NumEngines];
  port_mask_t engine_matched[NumEngines];
  port_t engine_match_out[NumEngines][NumPorts];
  port_mask_t engine_grant_request[NumEngines][NumPorts];
  port_mask_t engine_dropped[NumEngines][NumPorts];

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    mv_sched_engine u_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (engine_start[engine]),
        .request      (request),
        .request_out  (request_out),
        .update       (engine_update[engine]),
        .accept_valid (accept_valid),
        .accept_out   (accept_out),
        .out_new      (out_new),
        .drop         (drop),
        .reserve      (engine_reserve[engine]),
        .reserve_out  (engine_reserve_out[engine]),
        .in_matched   (engine_matched[engine]),
        .match_out    (engine_match_out[engine]),
        .grant_request(engine_grant_request[engine]),
        .dropped      (engine_dropped[engine])
    );
  end

  // at most one engine per pipeline stage, so the selections are and-or
  port_mask_t grant_request[NumPorts];

  always_comb begin
    grant_request = '{default: '0};
    update_drop   = '{default: '0};
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int in = 0; in < NumPorts; in++) begin
        if (grant_issue[engine])
          grant_request[in] = grant_request[in] | engine_grant_request[engine][in];
        update_drop[in] = update_drop[in] | engine_dropped[engine][in];
      end
    end
  end

  // pairs matched by an engine that has not committed yet, and by the engines
  // other than the one committing
  port_mask_t engine_pairs[NumPorts];
  port_mask_t other_pairs [NumPorts];

  always_comb begin
    engine_pairs = '{default: '0};
    other_pairs  = '{default: '0};
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int in = 0; in < NumPorts; in++) begin
        if (busy[engine] && engine_matched[engine][in]) begin
          engine_pairs[in][engine_match_out[engine][in]] = 1'b1;
          if (!commit_select[engine]) other_pairs[in][engine_match_out[engine][in]] = 1'b1;
        end
      end
    end
    if (engine_update != '0) begin
      for (int in = 0; in < NumPorts; in++) begin
        engine_pairs[in] = engine_pairs[in] | accepted_pair[in];
        other_pairs[in]  = other_pairs[in] | accepted_pair[in];
      end
    end
  end

  port_mask_t age_hold[NumPorts];

  // grant bank, one arbiter per output over inputs
  port_mask_t grant_by_out[NumPorts];
  key_t key_by_out[NumPorts][NumPorts];
  port_t grant_pointer[NumPorts];
  port_mask_t grant_valid;
  port_t grant_in[NumPorts];
  port_mask_t grant_top;

  always_comb begin
    for (int out = 0; out < NumPorts; out++) begin
      for (int in = 0; in < NumPorts; in++) begin
        grant_by_out[out][in] = grant_request[in][out];
        key_by_out[out][in] = {
          sched.voq_key[in][out][KeyWidth-1] && !age_hold[in][out],
          sched.voq_key[in][out][KeyWidth-2:0]
        };
      end
    end
  end

  mv_sched_arb_bank u_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (grant_by_out),
      .key      (key_by_out),
      .pointer  (grant_pointer),
      .win_valid(grant_valid),
      .win_index(grant_in),
      .win_top  (grant_top)
  );

  // accept bank, one arbiter per input over the outputs that granted it
  port_mask_t granted[NumPorts];
  port_mask_t claim[NumPorts];
  key_t key_by_in[NumPorts][NumPorts];
  port_t accept_pointer[NumPorts];

  // An input accepts on the age bit only where its own grant claimed the pair
  // and no claim, match or commit of another engine has set the hold since.
  // The top bit of a grant is the age bit that the grant ranked by.
  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      for (int out = 0; out < NumPorts; out++) begin
        granted[in][out] = grant_valid[out] && grant_in[out] == port_t'(in);
        claim[in][out] = granted[in][out] && grant_top[out];
        key_by_in[in][out] = {
          sched.voq_key[in][out][KeyWidth-1] && grant_top[out] && !age_hold[in][out],
          sched.voq_key[in][out][KeyWidth-2:0]
        };
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  port_mask_t accept_top;
  /* verilator lint_on UNUSEDSIGNAL */

  mv_sched_arb_bank u_accept (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (granted),
      .key      (key_by_in),
      .pointer  (accept_pointer),
      .win_valid(accept_valid),
      .win_index(accept_out),
      .win_top  (accept_top)
  );

  // pointers move in the first iteration only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_pointer  <= '{default: '0};
      accept_pointer <= '{default: '0};
    end else if (pointer_update != '0) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (accept_valid[port]) accept_pointer[port] <= accept_out[port] + port_t'(1);
        if (out_new[port]) grant_pointer[port] <= out_new_in[port] + port_t'(1);
      end
    end
  end

  // committing engine
  port_mask_t select_matched;
  port_t select_match_out[NumPorts];
  port_mask_t select_reserve[NumPorts];
  port_mask_t select_reserve_out;

  always_comb begin
    select_matched = '0;
    select_match_out = '{default: '0};
    select_reserve = '{default: '0};
    select_reserve_out = '0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (commit_select[engine]) begin
        select_matched = select_matched | engine_matched[engine];
        select_reserve_out = select_reserve_out | engine_reserve_out[engine];
        for (int in = 0; in < NumPorts; in++) begin
          select_match_out[in] = select_match_out[in] | engine_match_out[engine][in];
          select_reserve[in]   = select_reserve[in] | engine_reserve[engine][in];
        end
      end
    end
  end

  // primary match, dropping fenced inputs and disabled outputs
  port_mask_t match_valid;
  port_t match_out[NumPorts];
  port_mask_t match_valid_q;
  port_t match_out_q[NumPorts];
  port_mask_t matched_out_q;
  port_t match_src_q[NumPorts];

  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      match_valid[in] = at_match && select_matched[in] && !sched.fenced[in] &&
          cfg.out_active[select_match_out[in]];
      match_out[in] = match_valid[in] ? select_match_out[in] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_valid_q <= '0;
      match_out_q <= '{default: '0};
      matched_out_q <= '0;
      match_src_q <= '{default: '0};
      own <= '{default: '0};
      own_out <= '0;
    end else if (at_match) begin
      match_valid_q <= match_valid;
      match_out_q   <= match_out;
      matched_out_q <= '0;
      match_src_q   <= '{default: '0};
      for (int in = 0; in < NumPorts; in++) begin
        if (match_valid[in]) begin
          matched_out_q[match_out[in]] <= 1'b1;
          match_src_q[match_out[in]]   <= port_t'(in);
        end
      end
      own <= select_reserve;
      own_out <= select_reserve_out;
    end
  end

  // extension candidates, free outputs and the pairs other engines hold
  port_mask_t ext_cand_q [NumPorts];
  port_mask_t ext_free_q;
  port_mask_t ext_held_q [NumPorts];

  // Everything the extension reads besides lengths, reservations and credits
  // is taken in PhBind, so that its arbiters start from registers. out_active
  // and slot_count do not change from PhBind to PhCommit, and the held pairs
  // include the accepts of an update in PhBind, so they are the matches that
  // stand at the start of PhCommit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ext_cand_q <= '{default: '0};
      ext_free_q <= '0;
      ext_held_q <= '{default: '0};
    end else if (at_bind) begin
      ext_cand_q <= sched.ext_cand;
      ext_free_q <= cfg.out_active & ~matched_out_q;
      ext_held_q <= other_pairs;
    end
  end

  // rotating start, inputs at or after slot_count mod N
  port_mask_t from_start;
  port_mask_t ext_start_q;

  always_comb begin
    for (int in = 0; in < NumPorts; in++) from_start[in] = port_t'(in) >= port_t'(slot.slot_count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ext_start_q <= '0;
    else if (at_bind) ext_start_q <= from_start;
  end

  // fanout extension and final commit
  port_mask_t ext_grant[NumPorts];
  port_mask_t ext_valid;
  port_t ext_src[NumPorts];
  port_mask_t commit_valid;
  port_mask_t commit_bitmap[NumPorts];
  port_mask_t src_valid;
  port_t src[NumPorts];

  mv_sched_extend u_extend (
      .voq_len    (sched.voq_len),
      .pend       (pend),
      .own        (own),
      .match_valid(match_valid_q),
      .ext_cand   (ext_cand_q),
      .out_free   (ext_free_q),
      .held       (ext_held_q),
      .credit     (out_credit),
      .pend_out   (pend_out),
      .own_out    (own_out),
      .from_start (ext_start_q),
      .grant      (ext_grant),
      .out_valid  (ext_valid),
      .out_src    (ext_src)
  );

  always_comb begin
    commit_valid = at_commit ? match_valid_q : '0;
    for (int in = 0; in < NumPorts; in++) begin
      commit_bitmap[in] = '0;
      if (commit_valid[in])
        commit_bitmap[in] = (port_mask_t'(1) << match_out_q[in]) | ext_grant[in];
    end
    src_valid = at_commit ? matched_out_q | ext_valid : '0;
    for (int out = 0; out < NumPorts; out++) begin
      src[out] = '0;
      if (src_valid[out]) src[out] = matched_out_q[out] ? match_src_q[out] : ext_src[out];
    end
    served = src_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '{default: '0};
    end else if (at_commit) begin
      committed <= commit_bitmap;
    end
  end

  // age override held off while the head cell is already granted
  mv_sched_age_hold #(
      .ClaimCycles(UpdateStep - AcceptStep)
  ) u_age_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .claim        (claim),
      .matched      (engine_pairs),
      .commit       (at_commit),
      .commit_bitmap(commit_bitmap),
      .hold         (age_hold)
  );

  // unit outputs
  assign sched.match_valid = match_valid;
  assign sched.match_out = match_out;
  assign sched.commit_valid = commit_valid;
  assign sched.commit_bitmap = commit_bitmap;
  assign sched.src_valid = src_valid;
  assign sched.src = src;

endmodule
