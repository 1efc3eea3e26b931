module mv_sched_age_hold
  import mv_pkg::*;
#(
    parameter int ClaimCycles = 2
) (
    input  logic       clk,
    input  logic       rst_n,
    input  port_mask_t claim        [NumPorts],
    input  port_mask_t matched      [NumPorts],
    input  logic       commit,
    input  port_mask_t commit_bitmap[NumPorts],
    output port_mask_t hold         [NumPorts]
);

  localparam int CommitSlots = 2;

  port_mask_t claim_q[ClaimCycles-1][NumPorts];
  port_mask_t committed_q[CommitSlots][NumPorts];
  port_mask_t hold_next[NumPorts];

  // a claim lasts until its accept is known, a match until its commit, and a
  // commit until the head change has reached the key
  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      hold_next[in] = claim[in] | matched[in];
      for (int stage = 0; stage < ClaimCycles - 1; stage++) hold_next[in] |= claim_q[stage][in];
      for (int slot = 0; slot < CommitSlots; slot++) hold_next[in] |= committed_q[slot][in];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q <= '{default: '0};
      committed_q <= '{default: '0};
      hold <= '{default: '0};
    end else begin
      claim_q[0] <= claim;
      for (int stage = 1; stage < ClaimCycles - 1; stage++) claim_q[stage] <= claim_q[stage-1];
      if (commit) begin
        committed_q[0] <= commit_bitmap;
        for (int slot = 1; slot < CommitSlots; slot++) committed_q[slot] <= committed_q[slot-1];
      end
      hold <= hold_next;
    end
  end

endmodule
