module mv_voq_formal
  import mv_pkg::*;
(
    input logic clk,
    input logic enqueue_any,
    input ptr_t enqueue_ptr_any,
    input class_t enqueue_class_any,
    input port_mask_t enqueue_bitmap_any,
    input key_t key_any[NumPorts][NumClasses],
    input logic match_any,
    input port_t match_out_any,
    input port_mask_t extend_any
);

  localparam int Index = 0;

  logic   rst_n = 1'b0;
  phase_t phase_q = '0;

  // reset in the first cycle only
  always_ff @(posedge clk) rst_n <= 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_q + phase_t'(1);
  end

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_voq_enq_if voq_enq ();
  mv_refcnt_if refcnt ();
  mv_weight_if weight ();
  mv_sched_if sched ();
  mv_read_if read ();
  mv_ecc_link_if ecc_link ();
  mv_flush_if flush ();
  mv_stats_if stats ();

  assign slot.phase = phase_q;
  assign slot.slot_start = (phase_q == '0);
  assign slot.slot_count = '0;

  // every output in service, no flush, no memory errors
  cfg_t active;

  always_comb begin
    active = '0;
    active.out_enable = '1;
  end

  assign cfg.active = active;
  assign cfg.out_active = '1;
  assign flush.flushing = '0;
  assign ecc_link.fenced = 1'b0;
  assign ecc_link.inject_valid = 1'b0;
  assign ecc_link.inject_double = 1'b0;
  assign weight.class_key = key_any;

  mv_voq_mgr #(
      .Index(Index)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot),
      .cfg     (cfg),
      .voq_enq (voq_enq),
      .refcnt  (refcnt),
      .weight  (weight),
      .sched   (sched),
      .read    (read),
      .ecc_link(ecc_link),
      .flush   (flush),
      .stats   (stats)
  );

  // expected lists, one FIFO of pointers per output and class
  ptr_t expected_q[NumPorts][NumClasses][CellsPerInput];
  len_t expected_len_q[NumPorts][NumClasses];
  len_t expected_voq[NumPorts];
  class_t class_of_q[CellsPerInput];
  logic [CellsPerInput-1:0] queued_q[NumPorts];
  logic [CellsPerInput-1:0] queued_any;

  always_comb begin
    queued_any = '0;
    for (int j = 0; j < NumPorts; j++) begin
      queued_any = queued_any | queued_q[j];
      expected_voq[j] = '0;
      for (int c = 0; c < NumClasses; c++) expected_voq[j] = expected_voq[j] + expected_len_q[j][c];
    end
  end

  // a cell is enqueued in PhEnqueue with a pointer that no list holds
  logic enqueue;
  port_mask_t enqueue_room;

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      enqueue_room[j] = int'(expected_len_q[j][enqueue_class_any]) < CellsPerInput;
    end
  end

  assign enqueue = rst_n && phase_q == phase_t'(PhEnqueue) && enqueue_any
      && enqueue_bitmap_any != '0 && (enqueue_bitmap_any & ~enqueue_room) == '0
      && !queued_any[enqueue_ptr_any];

  assign voq_enq.valid = enqueue;
  assign voq_enq.ptr = enqueue_ptr_any;
  assign voq_enq.cls = enqueue_class_any;
  assign voq_enq.bitmap = enqueue_bitmap_any;

  // scheduler: a match of an output with a queued cell in PhMatch, and its
  // commit in PhCommit with any of the extension candidates given in PhBind
  logic match;
  logic match_q;
  port_t match_out_q;
  port_mask_t extend_q;
  port_mask_t commit_bitmap;
  logic commit;
  port_mask_t dequeue_q;

  assign match = rst_n && phase_q == phase_t'(PhMatch) && match_any
      && expected_voq[match_out_any] != '0;
  assign commit = phase_q == phase_t'(PhCommit) && match_q;
  assign commit_bitmap = commit ? ((port_mask_t'(1) << match_out_q) | extend_q) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_q <= 1'b0;
      match_out_q <= '0;
      extend_q <= '0;
      dequeue_q <= '0;
    end else begin
      if (phase_q == phase_t'(PhMatch)) begin
        match_q <= match;
        match_out_q <= match_out_any;
      end
      if (phase_q == phase_t'(PhBind)) extend_q <= extend_any & sched.ext_cand[Index];
      if (phase_q == phase_t'(PhCommit)) dequeue_q <= commit_bitmap;
    end
  end

  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      sched.match_valid[in] = in == Index && match;
      sched.match_out[in] = in == Index ? match_out_any : '0;
      sched.commit_valid[in] = in == Index && commit;
      sched.commit_bitmap[in] = in == Index ? commit_bitmap : '0;
      sched.fenced[in] = 1'b0;
      for (int out = 0; out < NumPorts; out++) sched.voq_key[in][out] = '0;
    end
    sched.src_valid = '0;
    sched.src = '{default: '0};
  end

  // the cell read in PhDequeue must be the oldest of its class on every output it leaves by
  ptr_t leaving;
  class_t leaving_class;
  logic [NumPorts-1:0] in_order;

  assign leaving = read.ptr;
  assign leaving_class = class_of_q[leaving];

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      in_order[j] = !(read.valid && dequeue_q[j])
          || (expected_len_q[j][leaving_class] != '0
          && expected_q[j][leaving_class][0] == leaving);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_len_q <= '{default: '0};
      queued_q <= '{default: '0};
    end else begin
      for (int j = 0; j < NumPorts; j++) begin
        if (read.valid && dequeue_q[j]) begin
          for (int k = 0; k < CellsPerInput - 1; k++) begin
            expected_q[j][leaving_class][k] <= expected_q[j][leaving_class][k+1];
          end
          expected_len_q[j][leaving_class] <= expected_len_q[j][leaving_class] - len_t'(1);
          queued_q[j][leaving] <= 1'b0;
        end
        if (enqueue && enqueue_bitmap_any[j]) begin
          expected_q[j][enqueue_class_any][expected_len_q[j][enqueue_class_any]] <= enqueue_ptr_any;
          expected_len_q[j][enqueue_class_any] <= expected_len_q[j][enqueue_class_any] + len_t'(1);
          queued_q[j][enqueue_ptr_any] <= 1'b1;
        end
      end
      if (enqueue) class_of_q[enqueue_ptr_any] <= enqueue_class_any;
    end
  end

  // order, lengths and the service interfaces
  logic [NumPorts-1:0] voq_len_match;

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      voq_len_match[j] = sched.voq_len[Index][j] == expected_voq[j];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_in_order : assert (&in_order);
      a_read_with_commit :
      assert (read.valid == (phase_q == phase_t'(PhDequeue) && dequeue_q != '0));
      a_dec_count :
      assert (!refcnt.dec_valid || (refcnt.dec_ptr == read.ptr
          && int'(refcnt.dec_count) == $countones(
          dequeue_q
      )));
      a_no_flush : assert (!refcnt.flush_valid);
      a_no_error : assert (!ecc_link.dbe && ecc_link.sbe_count == '0);
      a_voq_len : assert (&voq_len_match);
    end
  end

  // reachability
  logic [NumPorts-1:0] long_pop;

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      long_pop[j] = read.valid && dequeue_q[j] && int'(expected_len_q[j][leaving_class]) >= 4;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_long_list : cover (long_pop != '0);
      c_multicast : cover (read.valid && $countones(dequeue_q) >= 2);
      c_second_class : cover (read.valid && leaving_class != '0 && expected_voq[0] >= len_t'(2));
    end
  end

endmodule
