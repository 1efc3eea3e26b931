module mv_voq_checker
  import mv_pkg::*;
#(
    parameter int WalkPhase = PhCommit
) (
    input logic   clk,
    input logic   rst_n,
    input phase_t phase,
    input logic   frozen,

    input logic enq_valid,
    input ptr_t enq_ptr,
    input port_mask_t enq_bitmap,
    input port_mask_t enq_hit,
    input class_t enq_cls,
    input port_mask_t bank_write,

    input logic match_valid,
    input port_t match_out,
    input logic commit_valid,
    input port_mask_t commit_bitmap,
    input port_mask_t ext_q,
    input logic bind_valid_q,
    input port_t bind_out_q,
    input class_t bind_cls_q,
    input ptr_t bind_ptr_q,
    input key_t class_key[NumPorts][NumClasses],

    input port_mask_t pop,
    input port_mask_t pop_read,
    input port_mask_t refill_q,
    input logic read_valid,
    input logic dec_valid,
    input refcount_t dec_count,

    input ptr_t head_q[NumPorts][NumClasses],
    input ptr_t second_q[NumPorts][NumClasses],
    input ptr_t tail_q[NumPorts][NumClasses],
    input len_t len_q[NumPorts][NumClasses],
    input len_t voq_len_q[NumPorts],

    input port_mask_t flushing,
    input logic walk_fire,
    input logic report_fire,
    input port_t walk_out_q,
    input class_t walk_cls_q,
    input ptr_t walk_ptr_q,
    input logic flush_valid,
    input ptr_t flush_ptr,

    input logic deq_valid,
    input port_mask_t deq_bitmap,
    input logic [NumClasses-1:0] mark_enable,
    input logic [NumClasses-1:0][LenWidth-1:0] mark_min,
    input logic [NumClasses-1:0][MarkSpanWidth-1:0] mark_span,
    input logic [NumClasses-1:0][MarkPexpWidth-1:0] mark_pexp,
    input logic [NumClasses-1:0] at_limit,
    input mark_rand_t mark_rand[NumPorts],
    input port_mask_t read_mark
);

  // extension candidates held from the bind for the commit check
  port_mask_t ext_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ext_held_q <= '0;
    else if (phase == phase_t'(PhBind)) ext_held_q <= ext_q;
  end

  // enqueue
  a_enq_phase :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> phase == phase_t'(PhEnqueue));
  a_enq_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> enq_bitmap != '0);
  a_enq_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_read & bank_write) == '0);
  a_enq_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) frozen |-> enq_hit == '0 && pop == '0);

  // bind and commit
  a_match_occupied :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == phase_t'(PhMatch) && match_valid && !frozen |-> voq_len_q[match_out] != '0);
  a_ext_phase :
  assert property (@(posedge clk) disable iff (!rst_n) phase != phase_t'(PhBind) |-> ext_q == '0);
  a_ext_not_matched :
  assert property (@(posedge clk) disable iff (!rst_n) ext_q[bind_out_q] == 1'b0);
  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == phase_t'(PhCommit) && commit_valid |-> bind_valid_q && commit_bitmap[bind_out_q]);
  a_commit_extension :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == phase_t'(PhCommit) && commit_valid |->
      (commit_bitmap & ~ext_held_q & ~(port_mask_t'(1) << bind_out_q)) == '0);

  // Expected class of every bind, the largest key sampled in the last commit phase among the
  // classes left after the last dequeue, lower class first on a tie. A class served by that
  // dequeue is ranked without its age bit.
  key_t sampled_key_q[NumPorts][NumClasses];
  port_mask_t served_q;
  class_t served_cls_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled_key_q <= '{default: '0};
      served_q <= '0;
      served_cls_q <= '0;
    end else begin
      if (phase == phase_t'(PhCommit)) sampled_key_q <= class_key;
      if (phase == phase_t'(PhDequeue)) begin
        served_q <= pop;
        served_cls_q <= bind_cls_q;
      end
    end
  end

  logic   expect_found;
  class_t expect_cls;
  key_t   expect_key;
  logic   other_aged;

  always_comb begin
    expect_found = 1'b0;
    expect_cls   = '0;
    expect_key   = '0;
    other_aged   = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      key_t rank;
      rank = sampled_key_q[bind_out_q][c];
      if (served_q[bind_out_q] && served_cls_q == class_t'(c)) rank[KeyWidth-1] = 1'b0;
      if (len_q[bind_out_q][c] != '0 && (!expect_found || rank > expect_key)) begin
        expect_found = 1'b1;
        expect_cls   = class_t'(c);
        expect_key   = rank;
      end
      if (len_q[bind_out_q][c] != '0 && served_cls_q != class_t'(c) &&
          sampled_key_q[bind_out_q][c][KeyWidth-1])
        other_aged = 1'b1;
    end
  end

  a_bind_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == phase_t'(PhBind) && bind_valid_q && !frozen |-> expect_found &&
      bind_cls_q == expect_cls);
  a_bind_served_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == phase_t'(PhBind) && bind_valid_q && !frozen && served_q[bind_out_q] &&
      bind_cls_q == served_cls_q |-> !other_aged);

  // dequeue outputs
  a_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> phase == phase_t'(PhDequeue));
  a_dec_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid == read_valid);
  a_dec_count :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec_count != '0);

  // Input-side mark, the rule over whole numbers on the queue lengths of the dequeue cycle,
  // checked on the registered mark in the cycle after it
  port_mask_t mark_expect;
  port_mask_t mark_expect_q;
  port_mask_t deq_bitmap_q;
  logic mark_enable_q;

  always_comb begin
    int span;
    int bits;
    int low;
    span = int'(mark_span[bind_cls_q]);
    if (span > MarkSpanMax) span = MarkSpanMax;
    bits = span + int'(mark_pexp[bind_cls_q]);
    if (bits > MarkRandWidth) bits = MarkRandWidth;
    low = int'(mark_min[bind_cls_q]);
    for (int j = 0; j < NumPorts; j++) begin
      int length;
      int draw;
      length = int'(len_q[j][bind_cls_q]);
      draw = int'(mark_rand[j]) & ((1 << bits) - 1);
      mark_expect[j] = deq_valid && deq_bitmap[j] && mark_enable[bind_cls_q] &&
          (length >= low + (1 << span) || (length >= low && length - low > draw) ||
           at_limit[bind_cls_q]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_expect_q <= '0;
      deq_bitmap_q  <= '0;
      mark_enable_q <= 1'b0;
    end else begin
      mark_expect_q <= mark_expect;
      deq_bitmap_q  <= deq_valid ? deq_bitmap : '0;
      mark_enable_q <= deq_valid && mark_enable[bind_cls_q];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_mark_rule : assert (read_mark == mark_expect_q);
    end
  end

  a_mark_after_reset :
  assert property (@(posedge clk) !rst_n |=> read_mark == '0);
  a_mark_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_mark != '0 |-> phase == phase_t'(PhRead));
  a_mark_in_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n) (read_mark & ~deq_bitmap_q) == '0);
  a_mark_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) read_mark != '0 |-> mark_enable_q);

  c_mark_multicast :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(read_mark) >= 2);
  c_mark_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_mark != '0 && (deq_bitmap_q & ~read_mark) != '0);

  // flush walk
  a_walk_phase :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> phase == phase_t'(WalkPhase));
  a_walk_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_fire |-> flushing[walk_out_q] && len_q[walk_out_q][walk_cls_q] != '0 &&
      head_q[walk_out_q][walk_cls_q] == walk_ptr_q);
  a_walk_decrement :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid == walk_fire && (!walk_fire || flush_ptr == walk_ptr_q));
  a_walk_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) frozen |-> !flush_valid);
  a_flushing_no_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n) (enq_hit & flushing) == '0);
  a_flushing_no_dequeue :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & flushing) == '0);

  logic fenced_cells_flushing;

  always_comb begin
    fenced_cells_flushing = 1'b0;
    for (int j = 0; j < NumPorts; j++) begin
      if (frozen && flushing[j] && voq_len_q[j] != '0) fenced_cells_flushing = 1'b1;
    end
  end

  c_flush_fenced_cells :
  cover property (@(posedge clk) disable iff (!rst_n) fenced_cells_flushing);

  // Expected order of every class list, a ring of pointers per output and
  // class kept from the enqueues. A frozen tile stops checking, because a
  // double-bit error leaves its lists as they were.
  ptr_t order_q[NumPorts][NumClasses][CellsPerInput];
  ptr_t order_head_q[NumPorts][NumClasses];
  len_t order_len_q[NumPorts][NumClasses];
  logic order_stop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head_q <= '{default: '0};
      order_len_q  <= '{default: '0};
      order_stop_q <= 1'b0;
    end else begin
      if (frozen) order_stop_q <= 1'b1;
      for (int j = 0; j < NumPorts; j++) begin
        logic   leave;
        class_t leave_cls;
        leave = pop[j] || (walk_fire && walk_out_q == port_t'(j));
        leave_cls = pop[j] ? bind_cls_q : walk_cls_q;
        if (enq_hit[j]) begin
          order_q[j][enq_cls][order_head_q[j][enq_cls]+ptr_t'(order_len_q[j][enq_cls])] <= enq_ptr;
        end
        for (int c = 0; c < NumClasses; c++) begin
          logic push_here;
          logic leave_here;
          push_here  = enq_hit[j] && enq_cls == class_t'(c);
          leave_here = leave && leave_cls == class_t'(c);
          if (report_fire && walk_out_q == port_t'(j) && walk_cls_q == class_t'(c)) begin
            order_len_q[j][c] <= '0;
          end else begin
            order_len_q[j][c] <= order_len_q[j][c] + len_t'(push_here) - len_t'(leave_here);
          end
          if (leave_here) order_head_q[j][c] <= order_head_q[j][c] + ptr_t'(1);
        end
      end
    end
  end

  logic [NumPorts-1:0] service_order;
  logic walk_order;

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      service_order[j] = !pop[j] || order_stop_q || frozen || (order_len_q[j][bind_cls_q] != '0
          && order_q[j][bind_cls_q][order_head_q[j][bind_cls_q]] == bind_ptr_q);
    end
    walk_order = !walk_fire || order_stop_q || (order_len_q[walk_out_q][walk_cls_q] != '0
        && order_q[walk_out_q][walk_cls_q][order_head_q[walk_out_q][walk_cls_q]] == walk_ptr_q);
  end

  // The order results are registered and checked one cycle later, so that
  // the assertions sample two flags instead of the whole ring of every list
  // (Verilator copies each sampled array at every evaluation). A failure is
  // reported at the clock edge after the one at which it is seen.
  logic service_order_q;
  logic walk_order_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      service_order_q <= 1'b1;
      walk_order_q    <= 1'b1;
    end else begin
      service_order_q <= &service_order;
      walk_order_q    <= walk_order;
    end
  end

  a_service_order :
  assert property (@(posedge clk) disable iff (!rst_n) service_order_q);
  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n) walk_order_q);

  for (genvar j = 0; j < NumPorts; j++) begin : g_port
    len_t class_sum;

    always_comb begin
      class_sum = '0;
      for (int c = 0; c < NumClasses; c++) class_sum = class_sum + len_q[j][c];
    end

    a_voq_sum :
    assert property (@(posedge clk) disable iff (!rst_n) voq_len_q[j] == class_sum);
    a_voq_bound :
    assert property (@(posedge clk) disable iff (!rst_n) voq_len_q[j] <= len_t'(CellsPerInput));
    a_pop_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[j] |-> len_q[j][bind_cls_q] != '0 && head_q[j][bind_cls_q] == bind_ptr_q);
    a_enq_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        enq_hit[j] |-> len_q[j][enq_cls] < len_t'(CellsPerInput));

    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      // the second entry waits one cycle for its refill on longer lists
      a_single_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          len_q[j][c] == len_t'(1) |-> head_q[j][c] == tail_q[j][c]);
      a_pair_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          len_q[j][c] == len_t'(2) |-> second_q[j][c] == tail_q[j][c] &&
          head_q[j][c] != tail_q[j][c]);
      a_long_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          len_q[j][c] > len_t'(2) && !refill_q[j] && !frozen |->
          head_q[j][c] != second_q[j][c] && second_q[j][c] != tail_q[j][c]);
    end
  end

endmodule

bind mv_voq_mgr mv_voq_checker #(
    .WalkPhase(PhWalk)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .phase        (slot.phase),
    .frozen       (frozen),
    .enq_valid    (voq_enq.valid),
    .enq_ptr      (enq_ptr),
    .enq_bitmap   (voq_enq.bitmap),
    .enq_hit      (enq_hit),
    .enq_cls      (enq_cls),
    .bank_write   (bank_write),
    .match_valid  (sched.match_valid[Index]),
    .match_out    (match_out),
    .commit_valid (sched.commit_valid[Index]),
    .commit_bitmap(sched.commit_bitmap[Index]),
    .ext_q        (ext_q),
    .bind_valid_q (bind_valid_q),
    .bind_out_q   (bind_out_q),
    .bind_cls_q   (bind_cls_q),
    .bind_ptr_q   (bind_ptr_q),
    .class_key    (weight.class_key),
    .pop          (pop),
    .pop_read     (pop_read),
    .refill_q     (refill_q),
    .read_valid   (read.valid),
    .dec_valid    (refcnt.dec_valid),
    .dec_count    (refcnt.dec_count),
    .head_q       (head_q),
    .second_q     (second_q),
    .tail_q       (tail_q),
    .len_q        (len_q),
    .voq_len_q    (voq_len_q),
    .flushing     (flush.flushing),
    .walk_fire    (walk_fire),
    .report_fire  (report_fire),
    .walk_out_q   (walk_out_q),
    .walk_cls_q   (walk_cls_q),
    .walk_ptr_q   (walk_ptr_q),
    .flush_valid  (refcnt.flush_valid),
    .flush_ptr    (refcnt.flush_ptr),
    .deq_valid    (deq_valid_q),
    .deq_bitmap   (deq_bitmap_q),
    .mark_enable  (cfg.active.mark_enable),
    .mark_min     (cfg.active.mark_min),
    .mark_span    (cfg.active.mark_span),
    .mark_pexp    (cfg.active.mark_pexp),
    .at_limit     (limit.at_limit),
    .mark_rand    (mark_rand.value),
    .read_mark    (read.mark)
);
