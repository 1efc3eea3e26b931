module mv_voq_mgr
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_voq_enq_if.voq voq_enq,
    mv_refcnt_if.voq refcnt,
    mv_weight_if.voq weight,
    mv_sched_if.voq sched,
    mv_read_if.voq read,
    mv_ecc_link_if.voq ecc_link,
    mv_flush_if.tile flush,
    mv_stats_if.voq stats,
    mv_limit_if.voq limit,
    mv_mark_rand_if.voq mark_rand
);

  localparam int CodeWidth = mv_secded_pkg::code_width(PtrWidth);
  localparam int CountWidth = $clog2(NumPorts + 1);
  localparam int NumPairs = NumClasses * (NumClasses - 1) / 2;

  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [NumClasses-1:0] class_mask_t;

  // the bind, commit and dequeue registers hand over in consecutive cycles
  if (PhBind != PhMatch + 1 || PhDequeue != PhCommit + 1 || PhCommit <= PhBind) begin : g_phase_order
    $error("mv_voq_mgr expects match, bind, commit and dequeue in consecutive phases");
  end
  if (PhEnqueue == PhDequeue) begin : g_port_share
    $error("mv_voq_mgr needs the enqueue write and the refill read in different phases");
  end

  // the walk reads a bank outside its enqueue and refill phases, and its decrement takes a cycle
  // of the reference-count pipeline that the initialisation and the service decrement leave free
  localparam int PhWalk = PhCommit;

  if (PhWalk == PhEnqueue || PhWalk == PhDequeue) begin : g_walk_phase
    $error("mv_voq_mgr needs the flush walk in a phase of its own");
  end

  // of the active set only the marking fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t active_unused;
  assign active_unused = cfg.active;
  /* verilator lint_on UNUSEDSIGNAL */

  // phase decode
  logic in_match;
  logic in_enqueue;
  logic in_commit;
  logic in_dequeue;
  logic in_walk;

  assign in_match   = (slot.phase == phase_t'(PhMatch));
  assign in_enqueue = (slot.phase == phase_t'(PhEnqueue));
  assign in_commit  = (slot.phase == phase_t'(PhCommit));
  assign in_dequeue = (slot.phase == phase_t'(PhDequeue));
  assign in_walk    = (slot.phase == phase_t'(PhWalk));

  // class queue state
  ptr_t head_q[NumPorts][NumClasses];
  ptr_t second_q[NumPorts][NumClasses];
  ptr_t tail_q[NumPorts][NumClasses];
  len_t len_q[NumPorts][NumClasses];
  len_t voq_len_q[NumPorts];
  logic [NumPorts-1:0][NumClasses-1:0] head_change_q;

  // per-output choice precomputed at the dequeue
  class_t best_cls_q[NumPorts];
  ptr_t best_ptr_q[NumPorts];
  logic [NumPairs-1:0] ahead_q[NumPorts];
  class_mask_t aged_q[NumPorts];

  // bind
  logic bind_valid_q;
  port_t bind_out_q;
  class_t bind_cls_q;
  ptr_t bind_ptr_q;
  port_mask_t ext_q;

  // commit
  logic deq_valid_q;
  port_mask_t deq_bitmap_q;
  refcount_t deq_count_q;

  // refill and error reports
  port_mask_t refill_q;
  class_t refill_cls_q[NumPorts];
  ptr_t refill_addr_q[NumPorts];
  port_mask_t err_single_q;
  port_mask_t err_double_q;
  sbe_count_t sbe_q;
  logic dbe_q;
  ptr_t dbe_addr_q;
  logic dbe_seen_q;
  logic inject_pending_q;
  logic inject_double_q;

  // flush walk and fenced report
  logic walk_valid_q;
  port_t walk_out_q;
  class_t walk_cls_q;
  ptr_t walk_ptr_q;
  logic walk_fire;
  port_mask_t walk_pop;
  logic report_fire;
  len_t report_len;
  logic flushed_q;
  class_t flush_class_q;
  len_t flush_count_q;

  logic frozen;
  assign frozen = ecc_link.fenced || dbe_seen_q;

  // enqueue decode
  logic enq_fire;
  class_t enq_cls;
  ptr_t enq_ptr;
  port_mask_t enq_hit;
  port_mask_t bank_write;

  assign enq_fire = in_enqueue && voq_enq.valid && !frozen;
  assign enq_cls  = voq_enq.cls;
  assign enq_ptr  = voq_enq.ptr;

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      enq_hit[j] = enq_fire && voq_enq.bitmap[j];
      bank_write[j] = enq_hit[j] && (len_q[j][enq_cls] > len_t'(1));
    end
  end

  // dequeue decode, one service pop and one walk pop per bank and slot at most
  port_mask_t pop;
  port_mask_t take;
  class_t take_cls[NumPorts];
  port_mask_t pop_read;

  assign walk_fire = in_walk && walk_valid_q && !frozen;

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      pop[j] = deq_valid_q && deq_bitmap_q[j] && !frozen;
      walk_pop[j] = walk_fire && (walk_out_q == port_t'(j));
      take[j] = pop[j] || walk_pop[j];
      take_cls[j] = walk_pop[j] ? walk_cls_q : bind_cls_q;
      pop_read[j] = take[j] && (len_q[j][take_cls[j]] > len_t'(3));
    end
  end

  // next-pointer banks
  code_t enq_code;
  code_t inject_flip;
  port_mask_t first_write;
  logic inject_now;
  logic inject_two;
  code_t read_code[NumPorts];
  ptr_t refill_ptr[NumPorts];
  port_mask_t read_single;
  port_mask_t read_double;

  mv_secded_enc #(
      .DataWidth(PtrWidth)
  ) u_enc (
      .data(enq_ptr),
      .code(enq_code)
  );

  assign inject_now  = inject_pending_q || ecc_link.inject_valid;
  assign inject_two  = ecc_link.inject_valid ? ecc_link.inject_double : inject_double_q;
  assign inject_flip = code_t'({inject_two, 1'b1});
  assign first_write = bank_write & (~bank_write + port_mask_t'(1));

  for (genvar j = 0; j < NumPorts; j++) begin : g_bank
    code_t write_code;
    ptr_t  bank_addr;

    assign write_code = (inject_now && first_write[j]) ? (enq_code ^ inject_flip) : enq_code;
    assign bank_addr  = bank_write[j] ? tail_q[j][enq_cls] : second_q[j][take_cls[j]];

    mv_ram_sp #(
        .Depth(CellsPerInput),
        .Width(CodeWidth)
    ) u_next (
        .clk  (clk),
        .en   (bank_write[j] || pop_read[j]),
        .we   (bank_write[j]),
        .addr (bank_addr),
        .wdata(write_code),
        .rdata(read_code[j])
    );

    mv_secded_dec #(
        .DataWidth(PtrWidth)
    ) u_dec (
        .code        (read_code[j]),
        .data        (refill_ptr[j]),
        .single_error(read_single[j]),
        .double_error(read_double[j])
    );
  end

  // queue lengths, a fenced report clears one class of a flushed output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NumPorts; j++) begin
        voq_len_q[j] <= '0;
        for (int c = 0; c < NumClasses; c++) len_q[j][c] <= '0;
      end
      head_change_q <= '0;
    end else begin
      for (int j = 0; j < NumPorts; j++) begin
        logic clear_out;
        clear_out = report_fire && (walk_out_q == port_t'(j));
        voq_len_q[j] <= voq_len_q[j] + len_t'(enq_hit[j]) - len_t'(take[j])
            - (clear_out ? report_len : '0);
        for (int c = 0; c < NumClasses; c++) begin
          logic push_here;
          logic pop_here;
          logic clear_here;
          push_here  = enq_hit[j] && (enq_cls == class_t'(c));
          pop_here   = take[j] && (take_cls[j] == class_t'(c));
          clear_here = clear_out && (walk_cls_q == class_t'(c));
          if (clear_here) len_q[j][c] <= '0;
          else len_q[j][c] <= len_q[j][c] + len_t'(push_here) - len_t'(pop_here);
          head_change_q[j][c] <= pop_here || clear_here || (push_here && (len_q[j][c] == '0));
        end
      end
    end
  end

  // head cache and tail
  always_ff @(posedge clk) begin
    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (enq_hit[j] && (enq_cls == class_t'(c))) begin
          if (len_q[j][c] == '0) head_q[j][c] <= enq_ptr;
          if (len_q[j][c] <= len_t'(1)) second_q[j][c] <= enq_ptr;
          tail_q[j][c] <= enq_ptr;
        end
        if (take[j] && (take_cls[j] == class_t'(c))) begin
          head_q[j][c] <= second_q[j][c];
          if (len_q[j][c] == len_t'(3)) second_q[j][c] <= tail_q[j][c];
        end
        // the second entry of a long list lands one cycle after its dequeue, only the head is bound
        if (refill_q[j] && (refill_cls_q[j] == class_t'(c)) && !read_double[j]) begin
          second_q[j][c] <= refill_ptr[j];
        end
      end
    end
  end

  // refill tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_q <= '0;
    end else begin
      refill_q <= pop_read;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NumPorts; j++) begin
      if (pop_read[j]) begin
        refill_cls_q[j]  <= take_cls[j];
        refill_addr_q[j] <= second_q[j][take_cls[j]];
      end
    end
  end

  // class order from the keys, sampled in the commit phase, age bits apart
  logic [NumPairs-1:0] ahead_d[NumPorts];
  class_mask_t aged_d[NumPorts];

  for (genvar j = 0; j < NumPorts; j++) begin : g_order
    for (genvar a = 0; a < NumClasses; a++) begin : g_first
      assign aged_d[j][a] = weight.class_key[j][a][KeyWidth-1];
      for (genvar b = a + 1; b < NumClasses; b++) begin : g_second
        localparam int Pair = a * NumClasses - a * (a + 1) / 2 + b - a - 1;
        assign ahead_d[j][Pair] =
            (weight.class_key[j][a][KeyWidth-2:0] >= weight.class_key[j][b][KeyWidth-2:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NumPorts; j++) ahead_q[j] <= '0;
      aged_q <= '{default: '0};
    end else if (in_commit) begin
      ahead_q <= ahead_d;
      aged_q  <= aged_d;
    end
  end

  // best class of every output over the exact post-dequeue occupancy, so that a class emptied by
  // this dequeue is never bound in the next slot whatever its key still says
  class_t best_cls_d[NumPorts];
  ptr_t   best_ptr_d[NumPorts];

  // The class served by this dequeue loses its sampled age bit. Its key was taken before the
  // dequeue and still carries the override of the cell that leaves, while the new head starts
  // its wait at zero and the lane clears the bit before the next commit phase.
  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      class_mask_t occupied;
      class_mask_t aged;
      class_mask_t wins;
      ptr_t head_next[NumClasses];
      logic ahead;
      int pair;

      for (int c = 0; c < NumClasses; c++) begin
        logic pop_here;
        pop_here = pop[j] && (bind_cls_q == class_t'(c));
        occupied[c] = (len_q[j][c] != '0) && !(pop_here && (len_q[j][c] == len_t'(1)));
        aged[c] = aged_q[j][c] && !pop_here;
        head_next[c] = pop_here ? second_q[j][c] : head_q[j][c];
      end

      wins = occupied;
      pair = 0;
      for (int a = 0; a < NumClasses; a++) begin
        for (int b = a + 1; b < NumClasses; b++) begin
          ahead = (aged[a] && !aged[b]) || ((aged[a] == aged[b]) && ahead_q[j][pair]);
          if (occupied[b] && !ahead) wins[a] = 1'b0;
          if (occupied[a] && ahead) wins[b] = 1'b0;
          pair++;
        end
      end

      best_cls_d[j] = '0;
      best_ptr_d[j] = '0;
      for (int c = 0; c < NumClasses; c++) begin
        if (wins[c]) begin
          best_cls_d[j] = best_cls_d[j] | class_t'(c);
          best_ptr_d[j] = best_ptr_d[j] | head_next[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NumPorts; j++) best_cls_q[j] <= '0;
    end else if (in_dequeue) begin
      best_cls_q <= best_cls_d;
    end
  end

  always_ff @(posedge clk) begin
    if (in_dequeue) best_ptr_q <= best_ptr_d;
  end

  // bind: pick the matched output's best class and head, compare with every other head
  port_t match_out;
  class_t pick_cls;
  ptr_t pick_ptr;
  port_mask_t ext_d;

  assign match_out = sched.match_out[Index];
  assign pick_cls  = best_cls_q[match_out];
  assign pick_ptr  = best_ptr_q[match_out];

  logic [NumPorts-1:0][NumClasses-1:0] occupied_now;

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < NumClasses; c++) occupied_now[j][c] = (len_q[j][c] != '0);
    end
  end

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      ext_d[j] = (port_t'(j) != match_out) && cfg.out_active[j] && occupied_now[j][pick_cls] &&
          (head_q[j][pick_cls] == pick_ptr);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_valid_q <= 1'b0;
      bind_out_q <= '0;
      bind_cls_q <= '0;
      ext_q <= '0;
    end else begin
      ext_q <= (in_match && sched.match_valid[Index]) ? ext_d : '0;
      if (in_match) begin
        bind_valid_q <= sched.match_valid[Index];
        bind_out_q   <= match_out;
        bind_cls_q   <= pick_cls;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_match) bind_ptr_q <= pick_ptr;
  end

  // commit
  logic [CountWidth-1:0] commit_count;

  mv_popcount #(
      .Width(NumPorts)
  ) u_commit_count (
      .bits (sched.commit_bitmap[Index]),
      .count(commit_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deq_valid_q  <= 1'b0;
      deq_bitmap_q <= '0;
      deq_count_q  <= '0;
    end else begin
      deq_valid_q <= in_commit && sched.commit_valid[Index];
      if (in_commit) begin
        deq_bitmap_q <= sched.commit_bitmap[Index];
        deq_count_q  <= refcount_t'(commit_count);
      end
    end
  end

  // Input-side congestion mark of every copy that leaves in this dequeue, from registers only.
  // The mark is registered, so it reaches the reader one cycle after read.valid.
  localparam int DiffWidth = LenWidth + 1;
  localparam int BitsWidth = MarkSpanWidth + 1;

  typedef logic [DiffWidth-1:0] diff_t;
  typedef logic [BitsWidth-1:0] bits_t;

  logic mark_on;
  logic mark_limit;
  len_t mark_min;
  logic [MarkSpanWidth-1:0] mark_span;
  bits_t mark_bits;
  len_t above_mask;
  mark_rand_t rand_mask;
  port_mask_t mark_d;
  port_mask_t mark_q;

  always_comb begin
    logic [MarkSpanWidth-1:0] span_raw;
    bits_t bits_raw;
    mark_on = cfg.active.mark_enable[bind_cls_q];
    mark_limit = limit.at_limit[bind_cls_q];
    mark_min = cfg.active.mark_min[bind_cls_q];
    span_raw = cfg.active.mark_span[bind_cls_q];
    mark_span = (span_raw > MarkSpanWidth'(MarkSpanMax)) ? MarkSpanWidth'(MarkSpanMax) : span_raw;
    bits_raw = bits_t'(mark_span) + bits_t'(cfg.active.mark_pexp[bind_cls_q]);
    mark_bits = (bits_raw > bits_t'(MarkRandWidth)) ? bits_t'(MarkRandWidth) : bits_raw;
    for (int k = 0; k < LenWidth; k++) above_mask[k] = (k >= int'(mark_span));
    for (int k = 0; k < MarkRandWidth; k++) rand_mask[k] = (k < int'(mark_bits));
  end

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      diff_t diff;
      logic  past_min;
      logic  above;
      logic  drawn;
      diff = diff_t'(len_q[j][bind_cls_q]) - diff_t'(mark_min);
      past_min = !diff[LenWidth];
      above = past_min && ((len_t'(diff) & above_mask) != '0);
      drawn = past_min && (mark_rand_t'(len_t'(diff)) > (mark_rand.value[j] & rand_mask));
      mark_d[j] = deq_valid_q && deq_bitmap_q[j] && mark_on && (above || drawn || mark_limit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) mark_q <= '0;
    else mark_q <= mark_d;
  end

  // error reports and injection, every corrected word counts
  logic [CountWidth-1:0] sbe_words;

  mv_popcount #(
      .Width(NumPorts)
  ) u_sbe_count (
      .bits (err_single_q),
      .count(sbe_words)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_single_q <= '0;
      err_double_q <= '0;
      sbe_q <= '0;
      dbe_q <= 1'b0;
      dbe_addr_q <= '0;
      dbe_seen_q <= 1'b0;
      inject_pending_q <= 1'b0;
      inject_double_q <= 1'b0;
    end else begin
      err_single_q <= refill_q & read_single;
      err_double_q <= refill_q & read_double;
      sbe_q <= sbe_count_t'(sbe_words);
      dbe_q <= |err_double_q;
      for (int j = NumPorts - 1; j >= 0; j--) begin
        if (err_double_q[j]) dbe_addr_q <= refill_addr_q[j];
      end
      if (|(refill_q & read_double)) dbe_seen_q <= 1'b1;
      inject_pending_q <= inject_now && !(|bank_write);
      inject_double_q  <= inject_two;
    end
  end

  // flush walk choice, lowest flushing output with a queued copy and its lowest class, taken
  // every cycle so that a fenced tile can report one class per cycle
  port_mask_t out_left;
  class_t out_cls[NumPorts];
  logic choice_valid;
  port_t choice_out;
  class_t choice_cls;

  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      class_mask_t left;
      for (int c = 0; c < NumClasses; c++) begin
        left[c] = (len_q[j][c] != '0) &&
            !(report_fire && (walk_out_q == port_t'(j)) && (walk_cls_q == class_t'(c)));
      end
      out_left[j] = flush.flushing[j] && (left != '0);
      out_cls[j]  = '0;
      for (int c = NumClasses - 1; c >= 0; c--) begin
        if (left[c]) out_cls[j] = class_t'(c);
      end
    end
    choice_valid = (out_left != '0);
    choice_out   = '0;
    for (int j = NumPorts - 1; j >= 0; j--) begin
      if (out_left[j]) choice_out = port_t'(j);
    end
    choice_cls = out_cls[choice_out];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      walk_out_q   <= '0;
      walk_cls_q   <= '0;
    end else begin
      walk_valid_q <= choice_valid;
      walk_out_q   <= choice_out;
      walk_cls_q   <= choice_cls;
    end
  end

  // the head of a flushing output moves only by the walk, so the pointer taken in the cycle
  // before PhWalk is still the head when it is removed
  always_ff @(posedge clk) begin
    walk_ptr_q <= head_q[choice_out][choice_cls];
  end

  // a fenced tile does not walk, it counts what is left of a class as flushed at once
  assign report_len  = len_q[walk_out_q][walk_cls_q];
  assign report_fire = frozen && walk_valid_q && (report_len != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
      flush_class_q <= '0;
      flush_count_q <= '0;
    end else begin
      flushed_q <= walk_fire || report_fire;
      flush_class_q <= walk_cls_q;
      flush_count_q <= walk_fire ? len_t'(1) : report_len;
    end
  end

  // exports
  for (genvar j = 0; j < NumPorts; j++) begin : g_export
    assign sched.voq_len[Index][j] = voq_len_q[j];
  end

  assign sched.ext_cand[Index] = ext_q;
  assign weight.class_len = len_q;
  assign weight.head_change = head_change_q;

  assign read.valid = deq_valid_q;
  assign read.ptr = bind_ptr_q;
  assign read.mark = mark_q;
  assign refcnt.dec_valid = deq_valid_q;
  assign refcnt.dec_ptr = bind_ptr_q;
  assign refcnt.dec_count = deq_count_q;

  assign ecc_link.sbe_count = sbe_q;

  for (genvar j = 0; j < NumPorts; j++) begin : g_flush_busy
    assign flush.tile_busy[Index][j] = (voq_len_q[j] != '0) && !frozen;
  end
  assign refcnt.flush_valid = walk_fire;
  assign refcnt.flush_ptr = walk_ptr_q;
  assign stats.flushed[Index] = flushed_q;
  assign stats.flush_class[Index] = flush_class_q;
  assign stats.flush_count[Index] = flush_count_q;
  assign ecc_link.dbe = dbe_q;
  assign ecc_link.dbe_addr = dbe_addr_q;

endmodule
