module mv_sched_formal
  import mv_pkg::*;
(
    input logic clk,
    input port_mask_t enqueue_any[NumPorts],
    input key_t key_any[NumPorts][NumPorts],
    input port_mask_t fenced_any,
    input port_mask_t out_enable_any,
    input port_mask_t ext_cand_any[NumPorts],
    input port_mask_t credit_return_any
);

  logic rst_n = 1'b0;
  phase_t phase_q = '0;
  logic [PortWidth-1:0] slot_low_q = '0;

  // reset in the first cycle only
  always_ff @(posedge clk) rst_n <= 1'b1;

  // slot timing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      slot_low_q <= '0;
    end else begin
      phase_q <= phase_q + phase_t'(1);
      if (phase_q == phase_t'(SlotCycles - 1)) slot_low_q <= slot_low_q + 1'b1;
    end
  end

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_sched_if sched ();
  mv_credit_if credit ();

  assign slot.phase = phase_q;
  assign slot.slot_start = (phase_q == '0);
  assign slot.slot_count = slot_count_t'(slot_low_q);

  cfg_t active;

  always_comb begin
    active = '0;
    active.out_enable = out_enable_any;
  end

  assign cfg.active = active;
  assign cfg.out_active = active.out_enable;

  mv_scheduler dut (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot),
      .cfg   (cfg),
      .sched (sched),
      .credit(credit)
  );

  // queue lengths, arbitrary enqueues and the committed dequeues
  len_t length_q[NumPorts][NumPorts];
  port_mask_t dequeue_q[NumPorts];
  logic at_commit;
  logic at_dequeue;

  assign at_commit  = phase_q == phase_t'(PhCommit);
  assign at_dequeue = phase_q == phase_t'(PhDequeue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dequeue_q <= '{default: '0};
    end else if (at_commit) begin
      for (int in = 0; in < NumPorts; in++) dequeue_q[in] <= sched.commit_bitmap[in];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_q <= '{default: '0};
    end else begin
      for (int in = 0; in < NumPorts; in++) begin
        for (int out = 0; out < NumPorts; out++) begin
          length_q[in][out] <= length_q[in][out]
              + len_t'(enqueue_any[in][out] && length_q[in][out] < len_t'(CellsPerInput))
              - len_t'(at_dequeue && dequeue_q[in][out]);
        end
      end
    end
  end

  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      for (int out = 0; out < NumPorts; out++) begin
        sched.voq_len[in][out] = length_q[in][out];
        sched.voq_key[in][out] = key_any[in][out];
      end
      sched.ext_cand[in] = ext_cand_any[in];
    end
    sched.fenced = fenced_any;
  end

  // egress occupancy, a credit comes back only for a cell that was sent
  logic [EgressCreditWidth:0] held_q[NumPorts];
  port_mask_t credit_return;

  always_comb begin
    for (int out = 0; out < NumPorts; out++) begin
      credit_return[out] = credit_return_any[out] && held_q[out] != '0;
    end
  end

  assign credit.credit_return = credit_return;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '{default: '0};
    end else begin
      for (int out = 0; out < NumPorts; out++) begin
        held_q[out] <= held_q[out] + (EgressCreditWidth + 1)'(sched.src_valid[out])
            - (EgressCreditWidth + 1)'(credit_return[out]);
      end
    end
  end

  // double booking, queue underrun and credit overrun
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int out = 0; out < NumPorts; out++) begin
        int holders;
        holders = 0;
        for (int in = 0; in < NumPorts; in++) holders += int'(sched.commit_bitmap[in][out]);
        assert (holders <= 1);
        assert (holders == int'(sched.src_valid[out]));
        assert (int'(held_q[out]) <= EgressCells);
        assert (!sched.src_valid[out] || int'(held_q[out]) < EgressCells);
      end
      for (int in = 0; in < NumPorts; in++) begin
        for (int out = 0; out < NumPorts; out++) begin
          assert (!sched.commit_bitmap[in][out] || length_q[in][out] != '0);
        end
        assert (at_commit || sched.commit_bitmap[in] == '0);
      end
    end
  end

  // strengthening invariants, the booking checker's and the harness models
  logic [NumPorts-1:0] length_cover;
  logic [NumPorts-1:0] credit_match;

  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      length_cover[in] = 1'b1;
      for (int out = 0; out < NumPorts; out++) begin
        if (32'(length_q[in][out]) < 32'(dut.pend[in][out])
            + 32'(at_dequeue && dequeue_q[in][out])) begin
          length_cover[in] = 1'b0;
        end
        if (int'(length_q[in][out]) > CellsPerInput) length_cover[in] = 1'b0;
      end
      if (dequeue_q[in] != dut.committed[in]) length_cover[in] = 1'b0;
    end
    for (int out = 0; out < NumPorts; out++) begin
      credit_match[out] = int'(held_q[out]) + int'(dut.out_credit[out]) == EgressCells;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_length_cover : assert (&length_cover);
      a_credit_match : assert (&credit_match);
    end
  end

  // reachability of the checked cases
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover ($countones(sched.commit_bitmap[0]) >= 2);
      cover (sched.commit_valid == '1);
      cover (sched.src_valid[0] && held_q[0] == (EgressCreditWidth + 1)'(EgressCells - 1));
      cover (sched.commit_bitmap[1][2] && length_q[1][2] == len_t'(1));
      cover (phase_q == phase_t'(PhSnapshot) && length_q[1][2] == len_t'(1) && dut.pend[1][2] != '0
          && !dequeue_q[1][2]);
    end
  end

endmodule
