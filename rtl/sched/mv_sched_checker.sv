module mv_sched_checker
  import mv_pkg::*;
#(
    parameter int StepBits = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        at_match,
    input logic                        at_commit,
    input logic                        at_snapshot,
    input logic       [NumEngines-1:0] busy,
    input logic       [  StepBits-1:0] step            [NumEngines],
    input logic       [NumEngines-1:0] engine_start,
    input logic       [NumEngines-1:0] commit_select,
    input logic       [NumEngines-1:0] grant_issue,
    input logic       [NumEngines-1:0] grant_finish,
    input logic       [NumEngines-1:0] accept_issue,
    input logic       [NumEngines-1:0] accept_finish,
    input logic       [NumEngines-1:0] engine_update,
    input port_mask_t                  request         [  NumPorts],
    input port_mask_t                  request_out,
    input port_mask_t                  update_drop     [  NumPorts],
    input port_mask_t                  own             [  NumPorts],
    input port_mask_t                  own_out,
    input pend_t                       pend            [  NumPorts][NumPorts],
    input pend_t                       pend_out        [  NumPorts],
    input credit_t                     out_credit      [  NumPorts],
    input port_mask_t                  served,
    input port_mask_t                  match_valid,
    input port_t                       match_out       [  NumPorts],
    input port_mask_t                  commit_valid,
    input port_mask_t                  commit_bitmap   [  NumPorts],
    input port_mask_t                  src_valid,
    input port_t                       src             [  NumPorts],
    input port_mask_t                  out_active,
    input len_t                        voq_len         [  NumPorts][NumPorts],
    input port_mask_t                  committed       [  NumPorts],
    input key_t                        voq_key         [  NumPorts][NumPorts],
    input port_mask_t                  age_hold        [  NumPorts],
    input port_mask_t                  grant_valid,
    input port_t                       grant_in        [  NumPorts],
    input port_mask_t                  grant_top,
    input port_mask_t                  accept_valid,
    input port_t                       accept_out      [  NumPorts],
    input port_t                       accept_pointer  [  NumPorts],
    input port_mask_t                  engine_matched  [NumEngines],
    input port_t                       engine_match_out[NumEngines][NumPorts],
    input port_t                       rotating_start,
    input port_mask_t                  ext_start_q
);

  // pipeline stages hold one engine at most
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_issue))
  else $error("two engines issue to the grant arbiters");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_finish))
  else $error("two engines in the second grant stage");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept_issue))
  else $error("two engines issue to the accept arbiters");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept_finish))
  else $error("two engines in the second accept stage");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_update))
  else $error("two engines update in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      engine_start
  ) && $onehot0(
      commit_select
  ))
  else $error("engine selection is not one-hot");

  // an engine commits only after its last update
  logic commit_early;

  always_comb begin
    commit_early = 1'b0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (at_match && commit_select[engine] && int'(step[engine]) < EngineCycles - 1) begin
        commit_early = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !commit_early)
  else $error("engine commits before its matching is complete");

  assert property (@(posedge clk) disable iff (!rst_n) (busy & engine_start) == '0)
  else $error("engine restarted before its commit");

  // reservation counters stay within 0..L
  logic pend_bad;
  logic pend_out_bad;

  always_comb begin
    pend_bad = 1'b0;
    pend_out_bad = 1'b0;
    for (int out = 0; out < NumPorts; out++) begin
      for (int in = 0; in < NumPorts; in++) begin
        int next_pend;
        next_pend = int'(pend[in][out]) + int'(at_snapshot && request[in][out])
            - int'(update_drop[in][out]) - int'(at_commit && own[in][out]);
        if (next_pend < 0 || next_pend > NumEngines) pend_bad = 1'b1;
      end
      begin
        int next_out;
        next_out = int'(pend_out[out]) + int'(at_snapshot && request_out[out])
            - int'(at_commit && own_out[out]);
        if (next_out < 0 || next_out > NumEngines) pend_out_bad = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !pend_bad)
  else $error("voq reservation count out of range");

  assert property (@(posedge clk) disable iff (!rst_n) !pend_out_bad)
  else $error("output reservation count out of range");

  // credits stay within 0..E and cover the reservations
  logic credit_bad;

  always_comb begin
    credit_bad = 1'b0;
    for (int out = 0; out < NumPorts; out++) begin
      if (int'(out_credit[out]) > EgressCells) credit_bad = 1'b1;
      if (int'(pend_out[out]) > int'(out_credit[out])) credit_bad = 1'b1;
      if (served[out] && out_credit[out] == '0) credit_bad = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !credit_bad)
  else $error("output credit out of range");

  // outputs only in their phase
  assert property (@(posedge clk) disable iff (!rst_n) !at_match |-> match_valid == '0)
  else $error("match outside its phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      !at_commit |-> commit_valid == '0 && src_valid == '0)
  else $error("commit outside its phase");

  // the extension takes the enables of PhBind
  port_mask_t last_active;

  always_ff @(posedge clk) last_active <= out_active;

  assert property (@(posedge clk) disable iff (!rst_n) at_commit |-> out_active == last_active)
  else $error("out_active changed between PhBind and PhCommit");

  // a commit follows a presented match and includes the matched output
  port_mask_t last_match_valid;
  port_t last_match_out[NumPorts];

  always_ff @(posedge clk) begin
    if (at_match) begin
      last_match_valid <= match_valid;
      last_match_out   <= match_out;
    end
  end

  for (genvar in = 0; in < NumPorts; in++) begin : g_in
    assert property (@(posedge clk) disable iff (!rst_n) commit_bitmap[in] != '0 |-> commit_valid[in])
    else $error("commit bitmap without commit_valid on input %0d", in);

    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid[in] |-> last_match_valid[in] && commit_bitmap[in][last_match_out[in]])
    else $error("commit on input %0d without its match", in);
  end

  // one cell per output per slot, from the source given to the crossbar
  logic out_bad;

  always_comb begin
    out_bad = 1'b0;
    for (int out = 0; out < NumPorts; out++) begin
      int holders;
      holders = 0;
      for (int in = 0; in < NumPorts; in++) begin
        if (commit_bitmap[in][out]) begin
          holders++;
          if (src[out] != port_t'(in)) out_bad = 1'b1;
        end
      end
      if (holders > 1 || (holders == 1) != src_valid[out]) out_bad = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !out_bad)
  else $error("output given more than one cell or a wrong source");

  // claims, matches and commits behind the age hold
  port_mask_t grant_claim[NumPorts];
  port_mask_t claim_last[NumPorts];
  port_mask_t pairs_now[NumPorts];
  port_mask_t commit_last[2][NumPorts];
  port_mask_t hold_expected[NumPorts];

  always_comb begin
    pairs_now = '{default: '0};
    for (int in = 0; in < NumPorts; in++) begin
      for (int out = 0; out < NumPorts; out++) begin
        grant_claim[in][out] = grant_valid[out] && grant_in[out] == port_t'(in) && grant_top[out];
      end
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (busy[engine] && engine_matched[engine][in])
          pairs_now[in][engine_match_out[engine][in]] = 1'b1;
      end
      if (engine_update != '0 && accept_valid[in]) pairs_now[in][accept_out[in]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_last <= '{default: '0};
      commit_last <= '{default: '0};
      hold_expected <= '{default: '0};
    end else begin
      claim_last <= grant_claim;
      if (at_commit) begin
        commit_last[0] <= commit_bitmap;
        commit_last[1] <= commit_last[0];
      end
      for (int in = 0; in < NumPorts; in++) begin
        hold_expected[in] <= grant_claim[in] | claim_last[in] | pairs_now[in] | commit_last[0][in] |
            commit_last[1][in];
      end
    end
  end

  logic hold_bad;

  always_comb begin
    hold_bad = 1'b0;
    for (int in = 0; in < NumPorts; in++) if (age_hold[in] != hold_expected[in]) hold_bad = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !hold_bad)
  else $error("age hold differs from the claims, matches and commits behind it");

  // the claim bit of a grant is the age bit that its stage ranked by, two cycles earlier
  port_mask_t aged_free[NumPorts];
  port_mask_t aged_free_q[2][NumPorts];

  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      for (int out = 0; out < NumPorts; out++) begin
        aged_free[in][out] = voq_key[in][out][KeyWidth-1] && !age_hold[in][out];
      end
    end
  end

  always_ff @(posedge clk) begin
    aged_free_q[0] <= aged_free;
    aged_free_q[1] <= aged_free_q[0];
  end

  logic claim_bad;

  always_comb begin
    claim_bad = 1'b0;
    for (int out = 0; out < NumPorts; out++) begin
      if (grant_valid[out] && grant_top[out] != aged_free_q[1][grant_in[out]][out])
        claim_bad = 1'b1;
      if (!grant_valid[out] && grant_top[out]) claim_bad = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n, 2) |-> !claim_bad)
  else $error("grant claim bit differs from the age bit its grant ranked by");

  // accept by age only for a pair that its own grant claimed and nothing has held since
  logic [KeyWidth:0] accept_rank[NumPorts][NumPorts];
  port_mask_t accept_expected_valid;
  port_t accept_expected_out[NumPorts];
  port_mask_t accept_expected_valid_q[2];
  port_t accept_expected_out_q[2][NumPorts];

  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      accept_expected_valid[in] = 1'b0;
      accept_expected_out[in]   = '0;
      for (int out = 0; out < NumPorts; out++) begin
        accept_rank[in][out] = {
          voq_key[in][out][KeyWidth-1] && grant_top[out] && !age_hold[in][out],
          voq_key[in][out][KeyWidth-2:0],
          port_t'(out) >= accept_pointer[in]
        };
        if (grant_valid[out] && grant_in[out] == port_t'(in)) begin
          if (!accept_expected_valid[in] ||
              accept_rank[in][out] > accept_rank[in][accept_expected_out[in]]) begin
            accept_expected_out[in] = port_t'(out);
          end
          accept_expected_valid[in] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_expected_valid_q <= '{default: '0};
    end else begin
      accept_expected_valid_q[0] <= accept_expected_valid;
      accept_expected_valid_q[1] <= accept_expected_valid_q[0];
    end
    accept_expected_out_q[0] <= accept_expected_out;
    accept_expected_out_q[1] <= accept_expected_out_q[0];
  end

  logic accept_bad;

  always_comb begin
    accept_bad = accept_valid != accept_expected_valid_q[1];
    for (int in = 0; in < NumPorts; in++) begin
      if (accept_valid[in] && accept_out[in] != accept_expected_out_q[1][in]) accept_bad = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n, 2) |-> !accept_bad)
  else $error("accept ranked a pair by an age bit that its own grant did not claim");

  // no extension onto a pair that another engine in flight holds matched
  port_mask_t other_held[NumPorts];
  logic extend_bad;

  always_comb begin
    other_held = '{default: '0};
    extend_bad = 1'b0;
    for (int in = 0; in < NumPorts; in++) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (busy[engine] && !commit_select[engine] && engine_matched[engine][in])
          other_held[in][engine_match_out[engine][in]] = 1'b1;
      end
      if (commit_valid[in] &&
          (commit_bitmap[in] & ~(port_mask_t'(1) << last_match_out[in]) & other_held[in]) != '0)
        extend_bad = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !extend_bad)
  else $error("extension gave an output to an input that another engine holds matched to it");

  // the rotating start register follows slot_count
  logic start_bad;

  always_comb begin
    start_bad = 1'b0;
    for (int in = 0; in < NumPorts; in++) begin
      if (ext_start_q[in] != (port_t'(in) >= rotating_start)) start_bad = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) at_commit |-> !start_bad)
  else $error("extension start differs from slot_count in PhCommit");

  // a later engine takes its snapshot of a voq whose one cell an engine in flight holds
  logic one_cell_reserved;

  always_comb begin
    one_cell_reserved = 1'b0;
    for (int in = 0; in < NumPorts; in++) begin
      for (int out = 0; out < NumPorts; out++) begin
        if (voq_len[in][out] == len_t'(1) && pend[in][out] != '0 && !committed[in][out])
          one_cell_reserved = 1'b1;
      end
    end
  end

  c_one_cell_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) at_snapshot && one_cell_reserved);

`ifdef FORMAL
  // the same invariants as immediate assertions for the proof flow
  always @(posedge clk) begin
    if (rst_n) begin
      assert ((grant_issue & (grant_issue - 1'b1)) == '0);
      assert ((accept_issue & (accept_issue - 1'b1)) == '0);
      assert ((engine_update & (engine_update - 1'b1)) == '0);
      assert (!commit_early);
      assert (!pend_bad);
      assert (!pend_out_bad);
      assert (!credit_bad);
      assert (!out_bad);
      assert (!hold_bad);
      assert (!extend_bad);
      assert (!(at_commit && start_bad));
    end
  end

  logic [1:0] reset_seen;

  always @(posedge clk) reset_seen <= {reset_seen[0], rst_n};

  always @(posedge clk) begin
    if (rst_n && reset_seen == 2'b11) begin
      assert (!claim_bad);
      assert (!accept_bad);
    end
  end
`endif

endmodule

bind mv_scheduler mv_sched_checker #(
    .StepBits(StepBits)
) u_sched_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .at_match        (at_match),
    .at_commit       (at_commit),
    .at_snapshot     (at_snapshot),
    .busy            (busy),
    .step            (step),
    .engine_start    (engine_start),
    .commit_select   (commit_select),
    .grant_issue     (grant_issue),
    .grant_finish    (grant_finish),
    .accept_issue    (accept_issue),
    .accept_finish   (accept_finish),
    .engine_update   (engine_update),
    .request         (request),
    .request_out     (request_out),
    .update_drop     (update_drop),
    .own             (own),
    .own_out         (own_out),
    .pend            (pend),
    .pend_out        (pend_out),
    .out_credit      (out_credit),
    .served          (served),
    .match_valid     (match_valid),
    .match_out       (match_out),
    .commit_valid    (commit_valid),
    .commit_bitmap   (commit_bitmap),
    .src_valid       (src_valid),
    .src             (src),
    .out_active      (cfg.out_active),
    .voq_len         (sched.voq_len),
    .committed       (committed),
    .voq_key         (sched.voq_key),
    .age_hold        (age_hold),
    .grant_valid     (grant_valid),
    .grant_in        (grant_in),
    .grant_top       (grant_top),
    .accept_valid    (accept_valid),
    .accept_out      (accept_out),
    .accept_pointer  (accept_pointer),
    .engine_matched  (engine_matched),
    .engine_match_out(engine_match_out),
    .rotating_start  (port_t'(slot.slot_count)),
    .ext_start_q     (ext_start_q)
);
