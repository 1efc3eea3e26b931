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
    input port_mask_t extend_any,
    input logic [NumClasses-1:0] at_limit_any,
    input mark_rand_t mark_rand_any[NumPorts]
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
  mv_limit_if limit ();
  mv_mark_rand_if mark_rand ();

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
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot),
      .cfg      (cfg),
      .voq_enq  (voq_enq),
      .refcnt   (refcnt),
      .weight   (weight),
      .sched    (sched),
      .read     (read),
      .ecc_link (ecc_link),
      .flush    (flush),
      .stats    (stats),
      .limit    (limit),
      .mark_rand(mark_rand)
  );

  assign limit.at_limit  = at_limit_any;
  assign mark_rand.value = mark_rand_any;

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

  // strengthening invariants, the lists and the registers of the slot pipeline
  logic [NumPorts-1:0][NumClasses-1:0] list_state;
  logic [NumPorts-1:0][NumClasses-1:0] list_links;
  logic [NumPorts-1:0] best_state;
  logic [NumPorts-1:0] extend_state;

  for (genvar j = 0; j < NumPorts; j++) begin : g_list
    ptr_t link[CellsPerInput];
    logic link_single[CellsPerInput];
    logic link_double[CellsPerInput];
    ptr_t refill;
    logic refill_single;
    logic refill_double;

    for (genvar p = 0; p < CellsPerInput; p++) begin : g_word
      mv_secded_dec #(
          .DataWidth(PtrWidth)
      ) u_decoder (
          .code        (dut.g_bank[j].u_next.mem[p]),
          .data        (link[p]),
          .single_error(link_single[p]),
          .double_error(link_double[p])
      );
    end

    mv_secded_dec #(
        .DataWidth(PtrWidth)
    ) u_refill_decoder (
        .code        (dut.read_code[j]),
        .data        (refill),
        .single_error(refill_single),
        .double_error(refill_double)
    );

    always_comb begin
      for (int c = 0; c < NumClasses; c++) begin
        int   length;
        logic refilling;
        length = int'(expected_len_q[j][c]);
        refilling = dut.refill_q[j] && dut.refill_cls_q[j] == class_t'(c);
        list_state[j][c] = dut.len_q[j][c] == expected_len_q[j][c] && length <= CellsPerInput;
        if (length >= 1) begin
          if (dut.head_q[j][c] != expected_q[j][c][0]) list_state[j][c] = 1'b0;
          if (dut.tail_q[j][c] != expected_q[j][c][length-1]) list_state[j][c] = 1'b0;
        end
        if (length >= 2) begin
          if (refilling) begin
            if (refill_single || refill_double || refill != expected_q[j][c][1]) begin
              list_state[j][c] = 1'b0;
            end
          end else if (dut.second_q[j][c] != expected_q[j][c][1]) begin
            list_state[j][c] = 1'b0;
          end
        end
        if (refilling && length < 2) list_state[j][c] = 1'b0;
        list_links[j][c] = 1'b1;
        for (int k = 0; k < CellsPerInput; k++) begin
          ptr_t entry;
          entry = expected_q[j][c][k];
          if (k < length) begin
            if (class_of_q[entry] != class_t'(c) || !queued_q[j][entry]) list_links[j][c] = 1'b0;
            for (int other = 0; other < k; other++) begin
              if (expected_q[j][c][other] == entry) list_links[j][c] = 1'b0;
            end
          end
          if (k >= 1 && k + 1 < length) begin
            if (link_single[entry] || link_double[entry] || link[entry] != expected_q[j][c][k+1]) begin
              list_links[j][c] = 1'b0;
            end
          end
        end
      end
    end
  end

  // the bound class of every output heads an occupied list from the dequeue to the next match
  logic after_dequeue;

  assign after_dequeue = phase_q > phase_t'(PhDequeue) || phase_q == phase_t'(PhMatch);

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      class_t best;
      best = dut.best_cls_q[j];
      best_state[j] = !after_dequeue || expected_voq[j] == '0 || (expected_len_q[j][best] != '0
          && dut.best_ptr_q[j] == expected_q[j][best][0]);
      extend_state[j] = 1'b1;
      if (phase_q == phase_t'(PhBind) && dut.ext_q[j] || (phase_q == phase_t'(PhCommit)
          || phase_q == phase_t'(PhDequeue)) && extend_q[j]) begin
        extend_state[j] = expected_len_q[j][dut.bind_cls_q] != '0 && port_t'(j) != match_out_q
            && expected_q[j][dut.bind_cls_q][0] == dut.bind_ptr_q;
      end
      if (phase_q != phase_t'(PhBind) && dut.ext_q[j]) extend_state[j] = 1'b0;
    end
  end

  logic bind_state;
  logic quiet_state;

  always_comb begin
    bind_state = 1'b1;
    if (phase_q == phase_t'(PhBind) || phase_q == phase_t'(PhCommit)
        || phase_q == phase_t'(PhDequeue)) begin
      if (dut.bind_valid_q != match_q) bind_state = 1'b0;
      if (match_q && (dut.bind_out_q != match_out_q
          || expected_len_q[match_out_q][dut.bind_cls_q] == '0
          || expected_q[match_out_q][dut.bind_cls_q][0] != dut.bind_ptr_q)) begin
        bind_state = 1'b0;
      end
    end
    if (phase_q == phase_t'(PhDequeue)) begin
      if (dut.deq_valid_q != match_q) bind_state = 1'b0;
      if (match_q && (dut.deq_bitmap_q != dequeue_q
          || dequeue_q != ((port_mask_t'(1) << match_out_q) | extend_q))) begin
        bind_state = 1'b0;
      end
    end else if (dut.deq_valid_q) begin
      bind_state = 1'b0;
    end
    quiet_state = !dut.dbe_seen_q && !dut.inject_pending_q && dut.err_single_q == '0
        && dut.err_double_q == '0 && !dut.walk_valid_q
        && (dut.refill_q == '0 || phase_q == phase_t'(PhDequeue + 1));
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_list_state : assert (&list_state);
      a_list_links : assert (&list_links);
      a_best_state : assert (&best_state);
      a_extend_state : assert (&extend_state);
      a_bind_state : assert (bind_state);
      a_quiet_state : assert (quiet_state);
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
