`timescale 1ns / 1ps

module mv_voq_tb;
  import mv_pkg::*;

  localparam int Index = 1;
  localparam int MaxErrors = 10;

  typedef struct packed {
    logic enq;
    class_t cls;
    port_mask_t bitmap;
    logic match;
    port_t out;
    logic ext_all;
    logic inject;
    logic inject_double;
    logic match_if_busy;
    logic ext_none;
    port_mask_t flush_start;
    int reset_phase;
  } plan_t;

  typedef enum int {
    StepSlot,
    StepDrain,
    StepRandom,
    StepCall,
    StepWaitFlush
  } step_kind_e;

  typedef enum int {
    CallClearKeys,
    CallKeysR1,
    CallMarkR1,
    CallCheckR1,
    CallCheckSbe,
    CallFence,
    CallCheckFenced,
    CallCheckSbeBanks,
    CallCheckWalkErrors,
    CallMarkConfig,
    CallMarkWindow,
    CallMarkCheck
  } call_e;

  typedef struct packed {
    step_kind_e kind;
    call_e call;
    int count;
    plan_t plan;
  } step_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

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

  mv_slot_timer u_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot)
  );

  mv_mark_rng u_rng (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot),
      .mark_rand(mark_rand)
  );

  mv_voq_mgr #(
      .Index(Index)
  ) u_dut (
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

  // reference model: per output and class FIFO of cell pointers
  ptr_t model_q[NumPorts][NumClasses][$];
  int refs[CellsPerInput];
  ptr_t pool[$];
  key_t next_key[NumPorts][NumClasses];
  int expect_head_change[NumPorts][NumClasses];
  int seen_head_change[NumPorts][NumClasses];

  // outputs and class of the last slot's dequeue, ranked without the age bit by the next bind
  port_mask_t served_last;
  int served_cls_last;

  // corrupted next-pointer words, keyed by bank * CellsPerInput + address
  int corrupt[int];
  logic inject_pending;
  logic inject_pending_double;
  int expect_sbe;
  int expect_dbe;
  int seen_sbe;
  int seen_dbe;
  ptr_t expect_dbe_addr;
  ptr_t seen_dbe_addr;
  logic fenced;

  // output flush, the testbench plays the flush controller
  localparam int FlushSettle = 4;
  port_mask_t flushing_now;
  port_mask_t active_now;
  int flush_age[NumPorts];
  int flush_limit[NumPorts];
  int expect_flushed[NumClasses];
  int seen_flushed[NumClasses];
  int walk_sbe_pending;
  int walk_dbe_pending;
  ptr_t walk_dbe_addr;
  int walks_this_slot;
  logic walk_due;
  logic walk_seen_valid;
  ptr_t walk_seen_ptr;
  int sbe_banks_max;
  logic frozen_checked;

  // statistics for the coverage report
  int errors;
  int stat_binds;
  int stat_ext;
  int stat_ext_taken;
  int stat_multicast;
  int stat_short_same_slot[4];
  int stat_sbe;
  int stat_dbe;
  int stat_r1;
  int stat_class_skip;
  int stat_served_age;
  int stat_resets;
  int stat_refill_errors;
  int stat_flushes;
  int stat_walks;
  int stat_walk_same_slot;
  int stat_fenced_reports;
  int stat_walk_sbe;
  int stat_walk_dbe;
  int stat_sbe_banks;

  // congestion marking as the testbench configures it, applied at a slot start
  typedef struct {
    bit enable[NumClasses];
    int low[NumClasses];
    int span[NumClasses];
    int pexp[NumClasses];
  } mark_cfg_t;

  // one slot of the independence measurement, chances of a mark and the marks seen
  typedef struct {
    int  slot;
    real chance_a;
    real chance_b;
    bit  mark_a;
    bit  mark_b;
  } mark_sample_t;

  // The generator is modelled from its recurrence a(n + 521) = a(n + 32) ^ a(n). The window
  // holds the 521 positions that form the state of the current slot, and a slot step appends
  // the next 521 positions one at a time.
  localparam int GenDegree = 521;
  localparam int GenTap = 32;
  localparam logic [30:0] GenSeed = 31'h2B5C_39E7;
  localparam int DrawWidth = 16;
  localparam int SpanCeiling = 12;

  bit gen_window[$];
  logic gen_started;
  int slot_index;

  mark_cfg_t mark_cfg;
  mark_cfg_t mark_cfg_next;
  logic mark_cfg_due;
  mark_cfg_t mark_script[$];
  int limit_script[$];
  int limit_percent;
  port_mask_t mark_due;
  logic mark_pending;

  localparam int MarkOutA = 1 % NumPorts;
  localparam int MarkOutB = 2 % NumPorts;
  localparam int MarkOutC = 3 % NumPorts;
  logic mark_window;
  logic sample_pending;
  mark_sample_t sample_next;
  mark_sample_t samples[$];

  int stat_marks;
  int stat_mark_judged;
  int stat_mark_at_min;
  int stat_mark_ramp_top;
  int stat_mark_above;
  int stat_mark_off;
  int stat_mark_wide_span;
  int stat_mark_wide_draw;
  int stat_mark_limit;
  int stat_mark_split;
  int stat_mark_multicast_ramp;
  int stat_mark_checks;

  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic logic chance(int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("%0t ERROR: %s", $time, message);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  function automatic int ones(port_mask_t bits);
    int count;
    count = 0;
    for (int j = 0; j < NumPorts; j++) count += int'(bits[j]);
    return count;
  endfunction

  // marking generator
  function automatic void gen_reset();
    gen_window.delete();
    for (int k = 0; k < GenDegree; k++) gen_window.push_back(GenSeed[k%31]);
    gen_started = 1'b0;
  endfunction

  function automatic void gen_advance();
    for (int n = 0; n < GenDegree; n++) gen_window.push_back(gen_window[n+GenTap] ^ gen_window[n]);
    for (int n = 0; n < GenDegree; n++) void'(gen_window.pop_front());
  endfunction

  function automatic int gen_number(int out);
    int value;
    value = 0;
    for (int b = 0; b < DrawWidth; b++) value |= int'(gen_window[DrawWidth*out+b]) << b;
    return value;
  endfunction

  // marking rule
  function automatic int mark_span(int cls);
    return (mark_cfg.span[cls] > SpanCeiling) ? SpanCeiling : mark_cfg.span[cls];
  endfunction

  function automatic int mark_draw_bits(int cls);
    int bits;
    bits = mark_span(cls) + mark_cfg.pexp[cls];
    return (bits > DrawWidth) ? DrawWidth : bits;
  endfunction

  function automatic logic mark_above(int length, int cls);
    return length >= mark_cfg.low[cls] + (1 << mark_span(cls));
  endfunction

  function automatic logic mark_in_ramp(int length, int cls);
    return length >= mark_cfg.low[cls] && !mark_above(length, cls);
  endfunction

  function automatic logic mark_rule(int length, int cls, int number, logic at_limit);
    int draw;
    if (!mark_cfg.enable[cls]) return 1'b0;
    if (mark_above(length, cls) || at_limit) return 1'b1;
    draw = number % (1 << mark_draw_bits(cls));
    return length >= mark_cfg.low[cls] && length - mark_cfg.low[cls] > draw;
  endfunction

  // chance of a mark of a copy in the ramp
  function automatic real mark_chance(int length, int cls);
    return real'(length - mark_cfg.low[cls]) / real'(1 << mark_draw_bits(cls));
  endfunction

  function automatic mark_cfg_t reset_marking();
    mark_cfg_t values;
    for (int c = 0; c < NumClasses; c++) begin
      values.enable[c] = 1'b0;
      values.low[c] = 16;
      values.span[c] = 4;
      values.pexp[c] = 0;
    end
    return values;
  endfunction

  function automatic mark_cfg_t random_marking();
    mark_cfg_t values;
    for (int c = 0; c < NumClasses; c++) begin
      values.enable[c] = chance(70);
      values.low[c] = int'(rand_below(8));
      values.span[c] = chance(20) ? SpanCeiling + int'(rand_below(4)) : int'(rand_below(6));
      values.pexp[c] = chance(50) ? 0 : int'(rand_below(16));
    end
    return values;
  endfunction

  function automatic void drive_marking(mark_cfg_t values);
    mark_cfg = values;
    for (int c = 0; c < NumClasses; c++) begin
      cfg.active.mark_enable[c] = values.enable[c];
      cfg.active.mark_min[c] = len_t'(values.low[c]);
      cfg.active.mark_span[c] = MarkSpanWidth'(values.span[c]);
      cfg.active.mark_pexp[c] = MarkPexpWidth'(values.pexp[c]);
    end
  endfunction

  // judge every copy of a commit before the model removes it, and count the cases covered
  function automatic void mark_judge(int cls, port_mask_t commit);
    int in_ramp;
    int length_a;
    int length_b;
    mark_due = '0;
    in_ramp  = 0;
    for (int j = 0; j < NumPorts; j++) begin
      if (commit[j]) begin
        int   length;
        int   low;
        int   top;
        logic at_limit;
        length = model_q[j][cls].size();
        low = mark_cfg.low[cls];
        top = low + (1 << mark_span(cls));
        at_limit = limit.at_limit[cls];
        mark_due[j] = mark_rule(length, cls, gen_number(j), at_limit);
        stat_mark_judged++;
        if (mark_cfg.enable[cls]) begin
          if (!at_limit && length == low) stat_mark_at_min++;
          if (!at_limit && length == top - 1) stat_mark_ramp_top++;
          if (!at_limit && length == top) stat_mark_above++;
          if (at_limit && !mark_rule(length, cls, gen_number(j), 1'b0)) stat_mark_limit++;
          if (mark_cfg.span[cls] > SpanCeiling) stat_mark_wide_span++;
          if (mark_span(cls) + mark_cfg.pexp[cls] > DrawWidth) stat_mark_wide_draw++;
          if (mark_in_ramp(length, cls)) in_ramp++;
        end else if (at_limit || mark_above(length, cls)) begin
          stat_mark_off++;
        end
      end
    end
    if (mark_due != '0 && (commit & ~mark_due) != '0) stat_mark_split++;
    if (in_ramp >= 2) stat_mark_multicast_ramp++;
    mark_pending = 1'b1;

    // the measured outputs both in the ramp, with no limit bit
    length_a = model_q[MarkOutA][cls].size();
    length_b = model_q[MarkOutB][cls].size();
    sample_pending = mark_window && commit[MarkOutA] && commit[MarkOutB] &&
        !limit.at_limit[cls] && mark_cfg.enable[cls] && mark_in_ramp(length_a, cls) &&
        mark_in_ramp(length_b, cls);
    if (sample_pending) begin
      sample_next.slot = slot_index;
      sample_next.chance_a = mark_chance(length_a, cls);
      sample_next.chance_b = mark_chance(length_b, cls);
    end
  endfunction

  // Marks of one output in consecutive slots and of two outputs in one slot, against
  // independence. Each count is a sum of indicators whose chances are known from the queue
  // lengths, so under independence its mean and variance are known, with the covariance of
  // overlapping slot pairs included for the count along one output. A count within four
  // standard deviations of its mean passes. For a normal count a window of the sequence fails
  // with a chance of about 6e-5, while a draw repeated across slots or shared by two outputs
  // (a pair rate of p instead of p^2, at p = 1/2) moves the count by about 25 standard
  // deviations over 2,000 slots.
  function automatic void mark_check_window();
    real mean[4];
    real variance[4];
    int seen[4];
    int pairs[4];
    int leading;
    string names[4];
    names = '{"output A", "mark after mark on A", "mark after mark on B", "A and B in one slot"};
    for (int k = 0; k < 4; k++) begin
      mean[k] = 0.0;
      variance[k] = 0.0;
      seen[k] = 0;
      pairs[k] = 0;
    end
    leading = 0;
    foreach (samples[index]) begin
      real a;
      real b;
      a = samples[index].chance_a;
      b = samples[index].chance_b;
      mean[0] += a;
      variance[0] += a * (1.0 - a);
      seen[0] += int'(samples[index].mark_a);
      pairs[0]++;
      mean[3] += a * b;
      variance[3] += a * b * (1.0 - a * b);
      seen[3] += int'(samples[index].mark_a && samples[index].mark_b);
      pairs[3]++;
      if (index + 1 < samples.size() && samples[index+1].slot == samples[index].slot + 1) begin
        real next_a;
        real next_b;
        next_a = samples[index+1].chance_a;
        next_b = samples[index+1].chance_b;
        mean[1] += a * next_a;
        variance[1] += a * next_a * (1.0 - a * next_a);
        seen[1] += int'(samples[index].mark_a && samples[index+1].mark_a);
        leading += int'(samples[index].mark_a);
        pairs[1]++;
        mean[2] += b * next_b;
        variance[2] += b * next_b * (1.0 - b * next_b);
        seen[2] += int'(samples[index].mark_b && samples[index+1].mark_b);
        pairs[2]++;
        if (index + 2 < samples.size() && samples[index+2].slot == samples[index].slot + 2) begin
          real last_a;
          real last_b;
          last_a = samples[index+2].chance_a;
          last_b = samples[index+2].chance_b;
          variance[1] += 2.0 * (a * next_a * last_a - a * next_a * next_a * last_a);
          variance[2] += 2.0 * (b * next_b * last_b - b * next_b * next_b * last_b);
        end
      end
    end
    for (int k = 0; k < 4; k++) begin
      real tolerance;
      tolerance = 4.0 * $sqrt(variance[k]);
      $display("mark rate %s: %0d of %0d, expected %0.1f +- %0.1f", names[k], seen[k], pairs[k],
               mean[k], tolerance);
      if (pairs[k] < 1000) fail($sformatf("mark window: %0d samples for %s", pairs[k], names[k]));
      if ((real'(seen[k]) - mean[k]) > tolerance || (mean[k] - real'(seen[k])) > tolerance)
        fail($sformatf("mark rate %s outside the tolerance", names[k]));
    end
    if (leading != 0) begin
      $display("mark rate after a mark on A: %0.3f, mean chance %0.3f",
               real'(seen[1]) / real'(leading), mean[0] / real'(pairs[0]));
    end
    stat_mark_checks++;
  endfunction

  // Draws at a mark chance of p = 1/16 (r mod 16 == 0), read from the generator's outputs in the
  // dequeue cycle of every slot. The generator restarts at each reset, so a slot counts only when
  // its distance from reset is one past the furthest counted, and idle slots after the script
  // make up the rest of the count. Under independence each pair count is binomial with
  // q = p^2 = 1/256 per pair, plus the covariance of overlapping pairs along one output, and
  // passes within five standard deviations, which a normal count leaves with a chance of 6e-7.
  // Over 8,192 slots the mean is 32 and the limit 28 away, while a conditional rate of 1/2
  // instead of p puts 256 in the count, 40 standard deviations off.
  localparam int DrawClass = 6;
  localparam int DrawCounts = 5;
  localparam int DrawMinimum = 8192;

  int draw_position;
  int draw_reach;
  int draw_idle;
  logic draw_last_a;
  logic draw_last_c;
  int draw_seen[DrawCounts];

  function automatic mark_cfg_t draw_marking();
    return ramp_marking(DrawClass, 5, 2, 2);
  endfunction

  // r_A(s + 1) = r_A(s) ^ r_C(s) makes any two of the three A and C pair events imply the third,
  // so their counts agree and each catches a different fault
  function automatic void mark_draw();
    mark_cfg_t saved;
    int length;
    logic mark_a;
    logic mark_b;
    logic mark_c;
    if (draw_position != draw_reach + 1) return;
    draw_reach = draw_position;

    saved = mark_cfg;
    mark_cfg = draw_marking();
    length = mark_cfg.low[DrawClass] + 1;
    mark_a = mark_rule(length, DrawClass, int'(mark_rand.value[MarkOutA]), 1'b0);
    mark_b = mark_rule(length, DrawClass, int'(mark_rand.value[MarkOutB]), 1'b0);
    mark_c = mark_rule(length, DrawClass, int'(mark_rand.value[MarkOutC]), 1'b0);
    mark_cfg = saved;

    draw_seen[0] += int'(mark_a);
    draw_seen[1] += int'(draw_last_a && mark_a);
    draw_seen[2] += int'(mark_a && mark_b);
    draw_seen[3] += int'(mark_a && mark_c);
    draw_seen[4] += int'(draw_last_c && mark_a);
    draw_last_a = mark_a;
    draw_last_c = mark_c;
  endfunction

  task automatic mark_check_draws(int slots);
    mark_cfg_t saved;
    real p;
    real q;
    real mean[DrawCounts];
    real variance[DrawCounts];
    int total;
    string names[DrawCounts];
    names = '{"output A", "mark after mark on A", "A and B in one slot", "A and C in one slot",
              "A after C"};

    // idle slots up to the count
    while (slot.phase != phase_t'(PhDequeue)) @(negedge clk);
    draw_position++;
    mark_draw();
    while (draw_reach + 1 < slots) begin
      repeat (SlotCycles) @(negedge clk);
      draw_position++;
      draw_idle++;
      mark_draw();
    end

    saved = mark_cfg;
    mark_cfg = draw_marking();
    p = mark_chance(mark_cfg.low[DrawClass] + 1, DrawClass);
    mark_cfg = saved;
    q = p * p;
    total = draw_reach + 1;
    mean = '{total * p, (total - 1) * q, total * q, total * q, (total - 1) * q};
    variance = '{total * p * (1.0 - p),
                 (total - 1) * q * (1.0 - q) + 2.0 * (total - 2) * (q * p - q * q),
                 total * q * (1.0 - q), total * q * (1.0 - q), (total - 1) * q * (1.0 - q)};

    $display("mark rate at 1/16 over %0d slots, %0d idle slots added", total, draw_idle);
    for (int k = 0; k < DrawCounts; k++) begin
      real tolerance;
      tolerance = 5.0 * $sqrt(variance[k]);
      $display("mark rate at 1/16 %s: %0d, expected %0.1f +- %0.1f", names[k], draw_seen[k],
               mean[k], tolerance);
      if ((real'(draw_seen[k]) - mean[k]) > tolerance ||
          (mean[k] - real'(draw_seen[k])) > tolerance)
        fail($sformatf("mark rate at 1/16 %s outside the tolerance", names[k]));
    end
    if (draw_seen[0] != 0)
      $display("mark rate at 1/16 after a mark on A: %0.3f",
               real'(draw_seen[1]) / real'(draw_seen[0]));
    if (total < DrawMinimum) fail($sformatf("mark draws over %0d slots only", total));
    stat_mark_checks++;
  endtask

  function automatic plan_t idle_plan();
    plan_t plan;
    plan = '0;
    plan.reset_phase = -1;
    return plan;
  endfunction

  function automatic void model_clear();
    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < NumClasses; c++) begin
        model_q[j][c].delete();
        expect_head_change[j][c] = 0;
        seen_head_change[j][c]   = 0;
      end
    end
    served_last = '0;
    served_cls_last = 0;
    pool.delete();
    for (int p = 0; p < CellsPerInput; p++) begin
      refs[p] = 0;
      pool.push_back(ptr_t'(p));
    end
    pool.shuffle();
    corrupt.delete();
    inject_pending = 1'b0;
    inject_pending_double = 1'b0;
    expect_sbe = 0;
    expect_dbe = 0;
    seen_sbe = 0;
    seen_dbe = 0;
    fenced = 1'b0;
    flushing_now = '0;
    active_now = '1;
    for (int j = 0; j < NumPorts; j++) begin
      flush_age[j]   = 0;
      flush_limit[j] = 0;
    end
    for (int c = 0; c < NumClasses; c++) begin
      expect_flushed[c] = 0;
      seen_flushed[c]   = 0;
    end
    walk_sbe_pending = 0;
    walk_dbe_pending = 0;
    walks_this_slot = 0;
    walk_due = 1'b0;
    walk_seen_valid = 1'b0;
    sbe_banks_max = 0;
    frozen_checked = 1'b0;
    gen_reset();
    draw_position = -1;
    mark_pending   = 1'b0;
    sample_pending = 1'b0;
    // a reset breaks the run of consecutive slots of the mark window
    slot_index += 2;
  endfunction

  // a tile that has found an uncorrectable error takes no more walk steps
  function automatic logic model_frozen();
    return fenced || expect_dbe != 0 || walk_dbe_pending != 0;
  endfunction

  // a frozen tile counts every copy left for a flushing output as flushed and keeps its buffers
  function automatic void model_frozen_report();
    if (!model_frozen()) return;
    for (int j = 0; j < NumPorts; j++) begin
      if (flushing_now[j]) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (model_q[j][c].size() != 0) begin
            expect_flushed[c] += model_q[j][c].size();
            expect_head_change[j][c]++;
            model_q[j][c].delete();
            stat_fenced_reports++;
          end
        end
      end
    end
  endfunction

  // copies that a frozen tile may still be clearing, left out of the per-slot checks
  function automatic port_mask_t report_pending();
    return model_frozen() ? flushing_now : '0;
  endfunction

  function automatic int voq_total(int j);
    int total;
    total = 0;
    for (int c = 0; c < NumClasses; c++) total += model_q[j][c].size();
    return total;
  endfunction

  function automatic key_t rank_key(int out, int c);
    key_t key;
    key = weight.class_key[out][c];
    if (served_last[out] && c == served_cls_last) key[KeyWidth-1] = 1'b0;
    return key;
  endfunction

  // class choice from the specification: exactly non-empty classes, largest key, lower class on ties
  function automatic int pick_class(int out);
    int best;
    best = -1;
    for (int c = 0; c < NumClasses; c++) begin
      if (model_q[out][c].size() != 0) begin
        if (best < 0 || rank_key(out, c) > rank_key(out, best)) best = c;
      end
    end
    return best;
  endfunction

  // the served class would have won again on the age bit of the cell that left
  function automatic logic served_age_decides(int out, int bound_cls);
    return served_last[out] && served_cls_last != bound_cls &&
        model_q[out][served_cls_last].size() != 0 &&
        weight.class_key[out][served_cls_last] > weight.class_key[out][bound_cls];
  endfunction

  function automatic void model_enqueue(ptr_t ptr, class_t cls, port_mask_t bitmap);
    logic written;
    written = 1'b0;
    for (int j = 0; j < NumPorts; j++) begin
      if (bitmap[j]) begin
        int size;
        size = model_q[j][cls].size();
        // appending behind two or more cells writes the old tail's next pointer
        if (size >= 2) begin
          int key;
          key = j * CellsPerInput + int'(model_q[j][cls][size-1]);
          corrupt.delete(key);
          if (inject_pending && !written) begin
            corrupt[key]   = inject_pending_double ? 2 : 1;
            inject_pending = 1'b0;
          end
          written = 1'b1;
        end
        if (size == 0) expect_head_change[j][cls]++;
        model_q[j][cls].push_back(ptr);
      end
    end
    refs[ptr] = ones(bitmap);
  endfunction

  // removing the head of a list of four or more refills from the bank, which
  // finds a corrupted word as a single (1) or double (2) bit error
  function automatic int refill_error(int out, int cls);
    int key;
    int kind;
    if (model_q[out][cls].size() < 4) return 0;
    key = out * CellsPerInput + int'(model_q[out][cls][1]);
    if (!corrupt.exists(key)) return 0;
    stat_refill_errors++;
    kind = corrupt[key];
    corrupt.delete(key);
    return kind;
  endfunction

  function automatic void release_copies(ptr_t ptr, int copies, string when);
    refs[ptr] -= copies;
    if (refs[ptr] < 0) fail($sformatf("reference count of %0d below zero%s", ptr, when));
    if (refs[ptr] == 0) pool.push_back(ptr);
    model_frozen_report();
  endfunction

  function automatic void model_dequeue(ptr_t ptr, int cls, port_mask_t bitmap);
    for (int j = 0; j < NumPorts; j++) begin
      if (bitmap[j]) begin
        int size;
        size = model_q[j][cls].size();
        if (size == 0 || model_q[j][cls][0] != ptr) begin
          fail($sformatf("model: cell %0d is not the head of (%0d,%0d)", ptr, j, cls));
        end else begin
          int error;
          error = refill_error(j, cls);
          if (error == 2) begin
            expect_dbe++;
            expect_dbe_addr = model_q[j][cls][1];
          end else if (error == 1) begin
            expect_sbe++;
          end
          void'(model_q[j][cls].pop_front());
          expect_head_change[j][cls]++;
        end
      end
    end
    release_copies(ptr, ones(bitmap), "");
  endfunction

  // one walk step: the head of a flushing list leaves, its error check runs like a refill
  function automatic void model_walk(ptr_t ptr);
    int out;
    int cls;
    int error;
    out = -1;
    cls = -1;
    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (out < 0 && flushing_now[j] && model_q[j][c].size() != 0 && model_q[j][c][0] == ptr) begin
          out = j;
          cls = c;
        end
      end
    end
    if (out < 0) begin
      fail($sformatf("walk removed cell %0d, which heads no flushing list", ptr));
      return;
    end
    error = refill_error(out, cls);
    if (error == 2) begin
      walk_dbe_pending++;
      walk_dbe_addr = model_q[out][cls][1];
      stat_walk_dbe++;
    end else if (error == 1) begin
      walk_sbe_pending++;
      stat_walk_sbe++;
    end
    void'(model_q[out][cls].pop_front());
    expect_head_change[out][cls]++;
    expect_flushed[cls]++;
    stat_walks++;
    release_copies(ptr, 1, " after a walk");
  endfunction

  // per-cycle monitors
  task automatic monitor();
    port_mask_t mark_expect;
    mark_expect = (mark_pending && int'(slot.phase) == PhRead) ? mark_due : '0;
    if (read.mark != mark_expect) fail($sformatf("read.mark %b, model %b", read.mark, mark_expect));
    stat_marks += ones(read.mark);
    if (int'(slot.phase) == PhRead) begin
      if (mark_pending && sample_pending) begin
        sample_next.mark_a = read.mark[MarkOutA];
        sample_next.mark_b = read.mark[MarkOutB];
        samples.push_back(sample_next);
      end
      mark_pending   = 1'b0;
      sample_pending = 1'b0;
    end

    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < NumClasses; c++) begin
        seen_head_change[j][c] += int'(weight.head_change[j][c]);
      end
    end
    seen_sbe += int'(ecc_link.sbe_count);
    if (int'(ecc_link.sbe_count) > sbe_banks_max) sbe_banks_max = int'(ecc_link.sbe_count);
    if (ecc_link.dbe) begin
      seen_dbe++;
      seen_dbe_addr = ecc_link.dbe_addr;
    end

    // walk steps and flushed counts
    if (refcnt.flush_valid) begin
      walks_this_slot++;
      if (int'(slot.phase) != PhCommit) fail("walk decrement outside PhCommit");
      if (model_frozen()) fail("walk decrement from a frozen tile");
      if (walks_this_slot > 1) fail("two walk decrements in one slot");
      walk_seen_valid = 1'b1;
      walk_seen_ptr   = refcnt.flush_ptr;
      model_walk(refcnt.flush_ptr);
    end
    if (stats.flushed[Index]) begin
      int c;
      c = int'(stats.flush_class[Index]);
      if (stats.flush_count[Index] == '0) fail("flushed report with a count of zero");
      seen_flushed[c] += int'(stats.flush_count[Index]);
      if (seen_flushed[c] > expect_flushed[c]) begin
        fail($sformatf(
             "flushed class %0d: %0d reported, model %0d", c, seen_flushed[c], expect_flushed[c]));
        seen_flushed[c] = expect_flushed[c];
      end
    end
  endtask

  function automatic logic flushed_settled();
    for (int c = 0; c < NumClasses; c++) if (seen_flushed[c] != expect_flushed[c]) return 1'b0;
    return 1'b1;
  endfunction

  // flush start and finish, in the cycles in which the controller changes them
  task automatic flush_update(int phase, port_mask_t start);
    if (phase == PhMatch) begin
      for (int j = 0; j < NumPorts; j++) if (flushing_now[j]) flush_age[j]++;
      active_now = active_now & ~start;
    end
    if (phase == PhBind) begin
      for (int j = 0; j < NumPorts; j++) begin
        if (flushing_now[j] && voq_total(
                j
            ) == 0 && flush_age[j] >= FlushSettle && flushed_settled()) begin
          flushing_now[j] = 1'b0;
          active_now[j]   = 1'b1;
          stat_flushes++;
        end else if (flushing_now[j] && flush_age[j] > flush_limit[j]) begin
          fail($sformatf("flush of output %0d not done after %0d slots", j, flush_age[j]));
          for (int c = 0; c < NumClasses; c++) model_q[j][c].delete();
          for (int c = 0; c < NumClasses; c++) seen_flushed[c] = expect_flushed[c];
          flushing_now[j] = 1'b0;
          active_now[j]   = 1'b1;
        end
      end
      // one walk step per slot is shared by every flushing output of the tile
      for (int j = 0; j < NumPorts; j++) begin
        if (start[j] && !flushing_now[j]) begin
          int copies;
          copies = voq_total(j);
          for (int k = 0; k < NumPorts; k++) begin
            if (flushing_now[k]) begin
              flush_limit[k] += copies;
              copies += voq_total(k);
            end
          end
          flushing_now[j] = 1'b1;
          flush_age[j] = 0;
          flush_limit[j] = copies + FlushSettle + 4;
        end
      end
      model_frozen_report();
      walk_due = 1'b0;
      if (!model_frozen()) begin
        for (int j = 0; j < NumPorts; j++)
        if (flushing_now[j] && voq_total(j) != 0) walk_due = 1'b1;
      end
    end
    flush.flushing = flushing_now;
    cfg.out_active = active_now;
  endtask

  task automatic check_lengths(string where, port_mask_t slack_bitmap, int slack_cls);
    for (int j = 0; j < NumPorts; j++) begin
      int total;
      int low;
      if (report_pending() [j]) continue;
      total = voq_total(j);
      low   = slack_bitmap[j] ? total - 1 : total;
      if (int'(sched.voq_len[Index][j]) < low || int'(sched.voq_len[Index][j]) > total) begin
        fail($sformatf("%s voq_len[%0d] %0d, model %0d", where, j, sched.voq_len[Index][j], total));
      end
      for (int c = 0; c < NumClasses; c++) begin
        int size;
        size = model_q[j][c].size();
        low  = (slack_bitmap[j] && slack_cls == c) ? size - 1 : size;
        if (int'(weight.class_len[j][c]) < low || int'(weight.class_len[j][c]) > size) begin
          fail($sformatf(
               "%s class_len[%0d][%0d] %0d, model %0d", where, j, c, weight.class_len[j][c], size));
        end
      end
    end
  endtask

  task automatic drive_idle();
    voq_enq.valid = 1'b0;
    voq_enq.ptr = '0;
    voq_enq.cls = '0;
    voq_enq.bitmap = '0;
    sched.match_valid = '0;
    for (int i = 0; i < NumPorts; i++) begin
      sched.match_out[i] = '0;
      sched.commit_bitmap[i] = '0;
    end
    sched.commit_valid = '0;
    ecc_link.inject_valid = 1'b0;
    ecc_link.inject_double = 1'b0;
  endtask

  task automatic do_reset(int cycles);
    drive_idle();
    rst_n = 1'b0;
    ecc_link.fenced = 1'b0;
    flush.flushing = '0;
    cfg.out_active = '1;
    repeat (cycles) @(negedge clk);
    // release just after a rising edge so the next cycle is the first of slot 0
    @(posedge clk);
    rst_n <= 1'b1;
    model_clear();
  endtask

  // one slot: the testbench plays the replicator, the scheduler and the weight generator
  task automatic do_slot(plan_t plan);
    logic matched;
    int bind_cls;
    ptr_t bind_ptr;
    port_mask_t expect_ext;
    port_mask_t commit;
    port_mask_t enq_bitmap;
    int enq_cls;

    matched = 1'b0;
    bind_cls = 0;
    bind_ptr = '0;
    expect_ext = '0;
    commit = '0;
    enq_bitmap = '0;
    enq_cls = -1;

    for (int phase = 0; phase < SlotCycles; phase++) begin
      @(negedge clk);
      drive_idle();
      if (phase == PhMatch) begin
        walks_this_slot = 0;
        walk_seen_valid = 1'b0;
      end
      monitor();

      // the generator steps and a new marking configuration applies at each slot start, and the
      // admission limit bits change in every cycle
      if (phase == 0) begin
        if (gen_started) gen_advance();
        gen_started = 1'b1;
        slot_index++;
        draw_position++;
        if (mark_cfg_due) drive_marking(mark_cfg_next);
        mark_cfg_due = 1'b0;
      end
      for (int c = 0; c < NumClasses; c++) limit.at_limit[c] = chance(limit_percent);
      if (phase == PhMatch || phase == PhBind) flush_update(phase, plan.flush_start);

      if (int'(slot.phase) != phase)
        fail($sformatf("slot phase %0d, expected %0d", slot.phase, phase));

      if (phase == plan.reset_phase) begin
        rst_n = 1'b0;
        stat_resets++;
        do_reset(3);
        return;
      end

      // outputs that belong to one phase only
      if (phase != PhBind && sched.ext_cand[Index] != '0) fail("ext_cand outside PhBind");
      if (phase != PhDequeue && (read.valid || refcnt.dec_valid))
        fail("read or dec outside PhDequeue");

      if (plan.inject && phase == PhMatch) begin
        ecc_link.inject_valid = 1'b1;
        ecc_link.inject_double = plan.inject_double;
        inject_pending = 1'b1;
        inject_pending_double = plan.inject_double;
      end

      if (phase == PhMatch) begin
        check_lengths("PhMatch", '0, -1);
        // an error found by the last refill read freezes the tile up to two cycles into this slot
        for (int j = 0; j < NumPorts; j++) begin
          logic busy;
          busy = (voq_total(j) != 0) && !model_frozen();
          if (!report_pending()[j] && model_frozen() == frozen_checked &&
              flush.tile_busy[Index][j] != busy) begin
            fail($sformatf("tile_busy[%0d] %b, model %b", j, flush.tile_busy[Index][j], busy));
          end
        end
        frozen_checked = model_frozen();
        if (plan.match && !fenced && active_now[plan.out]) begin
          bind_cls = pick_class(int'(plan.out));
          if (bind_cls < 0) begin
            fail($sformatf("plan matches empty VOQ %0d", plan.out));
          end else begin
            if (served_age_decides(int'(plan.out), bind_cls)) stat_served_age++;
            matched  = 1'b1;
            bind_ptr = model_q[plan.out][bind_cls][0];
            for (int j = 0; j < NumPorts; j++) begin
              if (j != int'(plan.out) && active_now[j] && model_q[j][bind_cls].size() != 0) begin
                expect_ext[j] = (model_q[j][bind_cls][0] == bind_ptr);
              end
            end
            for (int c = NumClasses - 1; c > bind_cls; c--) begin
              if (model_q[plan.out][c].size() == 0 &&
                  weight.class_key[plan.out][c] > weight.class_key[plan.out][bind_cls]) begin
                stat_class_skip++;
              end
            end
            sched.match_valid[Index] = 1'b1;
            sched.match_out[Index]   = plan.out;
            stat_binds++;
          end
        end
      end

      if (phase == PhBind) begin
        if (sched.ext_cand[Index] != (matched ? expect_ext : '0)) begin
          fail($sformatf(
               "ext_cand %b, model %b (out %0d class %0d cell %0d)",
               sched.ext_cand[Index],
               expect_ext,
               plan.out,
               bind_cls,
               bind_ptr
               ));
        end
        for (int j = 0; j < NumPorts; j++) begin
          for (int c = 0; c < NumClasses; c++) begin
            if (!report_pending() [j] && seen_head_change[j][c] != expect_head_change[j][c]) begin
              fail($sformatf(
                   "head_change[%0d][%0d] pulses %0d, model %0d",
                   j,
                   c,
                   seen_head_change[j][c],
                   expect_head_change[j][c]
                   ));
              seen_head_change[j][c] = expect_head_change[j][c];
            end
          end
        end
      end

      // the replicator masks the destinations with the outputs in service
      if (phase == PhEnqueue) plan.bitmap = plan.bitmap & active_now;

      if (phase == PhEnqueue && plan.enq && plan.bitmap != '0 && pool.size() != 0) begin
        ptr_t ptr;
        ptr = pool.pop_front();
        voq_enq.valid = 1'b1;
        voq_enq.ptr = ptr;
        voq_enq.cls = plan.cls;
        voq_enq.bitmap = plan.bitmap;
        if (ones(plan.bitmap) > 1) stat_multicast++;
        if (!fenced) begin
          for (int j = 0; j < NumPorts; j++) begin
            if (plan.bitmap[j] && matched && j == int'(plan.out) && int'(plan.cls) == bind_cls &&
                model_q[j][plan.cls].size() < 4) begin
              stat_short_same_slot[model_q[j][plan.cls].size()]++;
            end
          end
          enq_bitmap = plan.bitmap;
          enq_cls = int'(plan.cls);
          model_enqueue(ptr, plan.cls, plan.bitmap);
        end
      end

      if (phase == PhCommit) begin
        if (matched) begin
          commit = port_mask_t'(1) << plan.out;
          for (int j = 0; j < NumPorts; j++) begin
            if (expect_ext[j] && !plan.ext_none && (plan.ext_all || chance(70))) commit[j] = 1'b1;
          end
          stat_ext += ones(expect_ext);
          stat_ext_taken += ones(commit) - 1;
          sched.commit_valid[Index]  = 1'b1;
          sched.commit_bitmap[Index] = commit;
        end
        weight.class_key = next_key;
      end

      if (phase == PhDequeue) begin
        // at least one walk step in every slot in which a flushing list holds a copy
        if (walk_due && walks_this_slot == 0) fail("no walk step in a slot with copies to flush");
        if (matched && walk_seen_valid && walk_seen_ptr == bind_ptr) stat_walk_same_slot++;
        // the slot's enqueue may or may not show yet, the dequeue must not
        check_lengths("PhDequeue", enq_bitmap, enq_cls);
        if (seen_sbe != expect_sbe)
          fail($sformatf("sbe reports %0d, model %0d", seen_sbe, expect_sbe));
        if (seen_dbe != expect_dbe)
          fail($sformatf("dbe reports %0d, model %0d", seen_dbe, expect_dbe));
        if (seen_dbe != 0 && seen_dbe_addr != expect_dbe_addr) begin
          fail($sformatf("dbe_addr %0d, model %0d", seen_dbe_addr, expect_dbe_addr));
        end
        for (int j = 0; j < NumPorts; j++) begin
          int number;
          number = gen_number(j);
          if (int'(mark_rand.value[j]) != number)
            fail($sformatf("output %0d draws %04x, model %04x", j, mark_rand.value[j], number));
        end
        mark_draw();
        if (matched) mark_judge(bind_cls, commit);
        else mark_due = '0;
        if (matched) begin
          if (!read.valid || read.ptr != bind_ptr) begin
            fail($sformatf("read %b ptr %0d, model %0d", read.valid, read.ptr, bind_ptr));
          end
          if (!refcnt.dec_valid || refcnt.dec_ptr != bind_ptr || int'(refcnt.dec_count) != ones(
                  commit
              )) begin
            fail($sformatf(
                 "dec %b ptr %0d count %0d, model ptr %0d count %0d",
                 refcnt.dec_valid,
                 refcnt.dec_ptr,
                 refcnt.dec_count,
                 bind_ptr,
                 ones(
                     commit
                 )
                 ));
          end
          model_dequeue(bind_ptr, bind_cls, commit);
        end else if (read.valid || refcnt.dec_valid) begin
          fail("read or dec without a commit");
        end
        served_last = matched ? commit : '0;
        served_cls_last = bind_cls;
        // errors found by this slot's walk step are reported from the next slot
        expect_sbe += walk_sbe_pending;
        walk_sbe_pending = 0;
        if (walk_dbe_pending != 0) begin
          expect_dbe += walk_dbe_pending;
          expect_dbe_addr  = walk_dbe_addr;
          walk_dbe_pending = 0;
        end
      end
    end
  endtask

  // scenario script, run by one slot loop
  step_t script[$];
  int random_total;
  int random_left;
  int enq_percent;
  int match_percent;
  int multicast_percent;
  int class_span;
  int flush_percent;
  port_mask_t group[4];
  ptr_t r1_first_low;

  function automatic void add_plan(plan_t plan);
    step_t step;
    step = '0;
    step.kind = StepSlot;
    step.plan = plan;
    script.push_back(step);
  endfunction

  function automatic void add_enqueue(int cls, port_mask_t bitmap);
    plan_t plan;
    plan = idle_plan();
    plan.enq = 1'b1;
    plan.cls = class_t'(cls);
    plan.bitmap = bitmap;
    add_plan(plan);
  endfunction

  // an enqueue that corrupts the next-pointer word it writes
  function automatic void add_inject(int cls, port_mask_t bitmap, logic double_bit);
    plan_t plan;
    plan = idle_plan();
    plan.inject = 1'b1;
    plan.inject_double = double_bit;
    plan.enq = 1'b1;
    plan.cls = class_t'(cls);
    plan.bitmap = bitmap;
    add_plan(plan);
  endfunction

  // a list whose third cell corrupts the next pointer of the second
  function automatic void add_corrupted_list(int cls, int out, logic double_bit, int behind);
    add_enqueue(cls, bit_of(out));
    add_enqueue(cls, bit_of(out));
    add_inject(cls, bit_of(out), double_bit);
    for (int k = 0; k < behind; k++) add_enqueue(cls, bit_of(out));
  endfunction

  function automatic plan_t match_plan(int out);
    plan_t plan;
    plan = idle_plan();
    plan.match = 1'b1;
    plan.out = port_t'(out);
    return plan;
  endfunction

  function automatic void add_match(int out);
    plan_t plan;
    plan = match_plan(out);
    plan.ext_all = 1'b1;
    add_plan(plan);
  endfunction

  function automatic void add_idle(int count);
    repeat (count) add_plan(idle_plan());
  endfunction

  function automatic void add_step(step_kind_e kind, call_e call, int count);
    step_t step;
    step = '0;
    step.kind = kind;
    step.call = call;
    step.count = count;
    step.plan = idle_plan();
    script.push_back(step);
  endfunction

  function automatic void add_drain();
    add_step(StepDrain, CallClearKeys, 0);
    add_idle(1);
  endfunction

  function automatic void add_call(call_e call);
    add_step(StepCall, call, 0);
  endfunction

  function automatic void add_clear();
    add_call(CallClearKeys);
    add_idle(1);
  endfunction

  function automatic void add_flush(port_mask_t outputs);
    plan_t plan;
    plan = idle_plan();
    plan.flush_start = outputs;
    add_plan(plan);
    add_step(StepWaitFlush, CallClearKeys, 0);
  endfunction

  function automatic port_mask_t bit_of(int out);
    return port_mask_t'(1) << (out % NumPorts);
  endfunction

  // review finding R1: top class holds one cell, lower class behind it, two commits back to back
  function automatic void script_r1(int out);
    add_call(CallKeysR1);
    add_idle(1);
    add_enqueue(7, bit_of(out));
    for (int k = 0; k < 4; k++) add_enqueue(0, bit_of(out));
    add_call(CallMarkR1);
    add_match(out);
    add_match(out);
    add_call(CallCheckR1);
    add_drain();
  endfunction

  // lists of 0 to 3 cells with an enqueue and a dequeue in the same slot
  function automatic void script_short_queues(int out, int other);
    add_clear();
    for (int length = 0; length < 4; length++) begin
      for (int mode = 0; mode < 2; mode++) begin
        port_mask_t bitmap;
        bitmap = bit_of(out);
        if (mode == 1) bitmap = bitmap | bit_of(other);
        for (int k = 0; k < length; k++) add_enqueue(2, bitmap);
        for (int k = 0; k < 4; k++) begin
          plan_t plan;
          plan = idle_plan();
          plan.enq = (k < 3);
          plan.cls = class_t'(2);
          plan.bitmap = bitmap;
          plan.match_if_busy = 1'b1;
          plan.out = port_t'(out);
          plan.ext_all = (k != 1);
          add_plan(plan);
        end
        add_drain();
      end
    end
  endfunction

  // corrected and uncorrectable next-pointer errors, then the fence and a reset
  function automatic void script_ecc(int out);
    plan_t plan;
    add_clear();
    for (int double_bit = 0; double_bit < 2; double_bit++) begin
      add_corrupted_list(3, out, double_bit[0], 3);
      if (double_bit == 0) begin
        add_drain();
        add_idle(1);
        add_call(CallCheckSbe);
      end else begin
        add_match(out);
        add_idle(1);
        add_call(CallFence);
        for (int k = 0; k < 4; k++) begin
          plan = match_plan(out);
          plan.enq = 1'b1;
          plan.cls = class_t'(k);
          plan.bitmap = bit_of(out) | bit_of(out + 1);
          add_plan(plan);
        end
        add_call(CallCheckFenced);
        plan = idle_plan();
        plan.reset_phase = PhCommit;
        add_plan(plan);
      end
    end
  endfunction

  // unicast lists of every length class, one output flushed while another keeps its cells
  function automatic void script_flush_unicast(int out, int other);
    add_clear();
    for (int k = 0; k < 1; k++) add_enqueue(0, bit_of(out));
    for (int k = 0; k < 2; k++) add_enqueue(3, bit_of(out));
    for (int k = 0; k < 3; k++) add_enqueue(4, bit_of(out));
    for (int k = 0; k < 7; k++) add_enqueue(5, bit_of(out));
    for (int k = 0; k < 3; k++) add_enqueue(1, bit_of(other));
    add_flush(bit_of(out));
    for (int k = 0; k < 2; k++) add_enqueue(5, bit_of(out));
    add_drain();
  endfunction

  // multicast cells served on one output and flushed from the other, also in the same slot
  function automatic void script_flush_multicast(int out, int other);
    plan_t served;
    plan_t flushed;
    served = match_plan(other);
    served.ext_none = 1'b1;
    flushed = match_plan(other);
    flushed.flush_start = bit_of(out);
    add_clear();
    for (int k = 0; k < 6; k++) add_enqueue(2, bit_of(out) | bit_of(other));
    add_plan(served);
    add_plan(served);
    // the walk takes the cell that heads both lists while the same cell is served
    add_plan(served);
    for (int k = 0; k < 4; k++) add_enqueue(2, bit_of(out) | bit_of(other));
    add_plan(flushed);
    for (int k = 0; k < 3; k++) add_match(other);
    add_step(StepWaitFlush, CallClearKeys, 0);
    add_drain();

    // both lists start at the same cell when the flush starts
    for (int k = 0; k < 5; k++) add_enqueue(1, bit_of(out) | bit_of(other));
    add_plan(flushed);
    for (int k = 0; k < 4; k++) add_match(other);
    add_step(StepWaitFlush, CallClearKeys, 0);
    add_drain();
  endfunction

  // two banks correct a word in the same cycle
  function automatic void script_sbe_banks(int out, int other);
    add_clear();
    add_enqueue(6, bit_of(out) | bit_of(other));
    add_enqueue(6, bit_of(out) | bit_of(other));
    add_inject(6, bit_of(other), 1'b0);
    add_inject(6, bit_of(out), 1'b0);
    add_enqueue(6, bit_of(out) | bit_of(other));
    add_match(out);
    add_idle(1);
    add_call(CallCheckSbeBanks);
    add_drain();
  endfunction

  // corrected and uncorrectable errors read by the walk, then a flush of a fenced tile
  function automatic void script_flush_ecc(int out, int other);
    plan_t plan;
    add_clear();
    for (int double_bit = 0; double_bit < 2; double_bit++) begin
      add_corrupted_list(4, out, double_bit[0], 4);
      add_enqueue(3, bit_of(out) | bit_of(other));
      add_flush(bit_of(out));
    end
    add_call(CallCheckWalkErrors);
    add_call(CallFence);
    add_idle(1);
    // the fenced tile still holds copies for the other output
    add_flush(bit_of(other) | bit_of(out));
    plan = idle_plan();
    plan.reset_phase = PhBind;
    add_plan(plan);
  endfunction

  function automatic void add_marking(mark_cfg_t values, int limit_chance);
    mark_script.push_back(values);
    limit_script.push_back(limit_chance);
    add_call(CallMarkConfig);
  endfunction

  // one class marked on the given ramp, the others at the reset values
  function automatic mark_cfg_t ramp_marking(int cls, int low, int span, int pexp);
    mark_cfg_t values;
    values = reset_marking();
    values.enable[cls] = 1'b1;
    values.low[cls] = low;
    values.span[cls] = span;
    values.pexp[cls] = pexp;
    return values;
  endfunction

  // a queue filled past its ramp and drained, so that every length from above the ramp down to
  // one cell is judged, both bounds of the ramp included
  function automatic void script_mark_ramp(int out, int cls, int low, int span, int pexp);
    add_clear();
    add_marking(ramp_marking(cls, low, span, pexp), 0);
    for (int k = 0; k < low + (1 << span) + 2; k++) add_enqueue(cls, bit_of(out));
    add_drain();
  endfunction

  // the two copies of one cell judged on their own lengths, one at the lower bound of the ramp
  // and the other above it
  function automatic void script_mark_multicast(int cls);
    add_clear();
    add_marking(ramp_marking(cls, 4, 2, 0), 0);
    for (int k = 0; k < 4; k++) add_enqueue(cls, bit_of(MarkOutA) | bit_of(MarkOutB));
    for (int k = 0; k < 4; k++) add_enqueue(cls, bit_of(MarkOutB));
    add_drain();
  endfunction

  // the limit bit marks below the ramp, and never marks a class with marking off
  function automatic void script_mark_limit(int out, int cls);
    add_clear();
    add_marking(ramp_marking(cls, 100, 2, 0), 50);
    for (int k = 0; k < 8; k++) add_enqueue(cls, bit_of(out));
    for (int k = 0; k < 8; k++) add_enqueue((cls + 1) % NumClasses, bit_of(out));
    add_drain();
  endfunction

  // A long queue drained under a ramp wider than 12 cells and two draws wider than 16 bits.
  // At a few hundred cells a draw of the wrong width changes a few marks in a hundred.
  function automatic void script_mark_wide(int out, int cls, int cells);
    add_clear();
    add_marking(ramp_marking(cls, 0, 14, 0), 0);
    for (int k = 0; k < cells; k++) add_enqueue(cls, bit_of(out));
    for (int k = 0; k < cells / 3; k++) add_match(out);
    add_marking(ramp_marking(cls, 0, 8, 12), 0);
    for (int k = 0; k < cells / 3; k++) add_match(out);
    add_marking(ramp_marking(cls, 0, 12, 9), 0);
    add_drain();
  endfunction

  // The measurement window. A multicast cell for outputs A and B arrives in every slot and the
  // head cell leaves on both in the same slot, so both queues stay at 37 cells, 32 into a ramp
  // of 64, and every copy is marked with a chance of one half.
  function automatic void script_mark_window(int cls, int slots);
    plan_t plan;
    add_clear();
    add_marking(ramp_marking(cls, 5, 6, 0), 0);
    for (int k = 0; k < 36; k++) add_enqueue(cls, bit_of(MarkOutA) | bit_of(MarkOutB));
    add_call(CallMarkWindow);
    plan = match_plan(MarkOutA);
    plan.ext_all = 1'b1;
    plan.enq = 1'b1;
    plan.cls = class_t'(cls);
    plan.bitmap = bit_of(MarkOutA) | bit_of(MarkOutB);
    for (int k = 0; k < slots; k++) add_plan(plan);
    add_idle(1);
    add_call(CallMarkCheck);
    add_drain();
  endfunction

  function automatic void run_call(call_e call);
    int out;
    out = 5 % NumPorts;
    case (call)
      CallClearKeys: clear_keys();
      CallKeysR1: begin
        clear_keys();
        next_key[out][7] = key_t'(19'h7_0000);
        next_key[out][0] = key_t'(19'h0_0100);
      end
      CallMarkR1: r1_first_low = model_q[out][0][0];
      CallCheckR1: begin
        if (model_q[out][7].size() != 0 || model_q[out][0].size() != 3 ||
            model_q[out][0][0] == r1_first_low) begin
          fail("R1: second commit did not take the lower class");
        end
        stat_r1++;
      end
      CallCheckSbe: begin
        if (seen_sbe != 1 || expect_sbe != 1) fail("single-bit error not reported once");
        stat_sbe++;
      end
      CallFence: begin
        if (seen_dbe != 1 || expect_dbe != 1) fail("double-bit error not reported once");
        fenced = 1'b1;
        ecc_link.fenced = 1'b1;
      end
      CallCheckFenced: begin
        for (int j = 0; j < NumPorts; j++) begin
          if (sched.voq_len[Index][j] != len_t'(voq_total(j))) fail("fenced lists changed");
        end
        stat_dbe++;
      end
      CallCheckSbeBanks: begin
        if (sbe_banks_max < 2) fail("two corrected words in one cycle not counted as two");
        if (seen_sbe != expect_sbe) fail("corrected words miscounted");
        stat_sbe_banks++;
      end
      CallCheckWalkErrors: begin
        if (stat_walk_sbe == 0 || stat_walk_dbe == 0) fail("walk read no corrupted word");
        if (seen_dbe != 1 || expect_dbe != 1 || seen_sbe != expect_sbe) begin
          fail("errors found by the walk not reported");
        end
      end
      CallMarkConfig: begin
        mark_cfg_next = mark_script.pop_front();
        mark_cfg_due  = 1'b1;
        limit_percent = limit_script.pop_front();
      end
      CallMarkWindow: begin
        samples.delete();
        mark_window = 1'b1;
      end
      CallMarkCheck: begin
        mark_window = 1'b0;
        mark_check_window();
      end
      default: fail("unknown script call");
    endcase
  endfunction

  function automatic void clear_keys();
    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < NumClasses; c++) next_key[j][c] = '0;
    end
  endfunction

  // random traffic in epochs of filling and draining
  function automatic plan_t random_plan();
    plan_t plan;
    int index;
    index = random_total - random_left;
    if (index % 200 == 0) begin
      enq_percent = 20 + rand_below(80);
      match_percent = 30 + rand_below(70);
      multicast_percent = rand_below(100);
      class_span = 1 + rand_below(NumClasses);
      flush_percent = chance(50) ? 0 : 1 + rand_below(3);
      for (int g = 0; g < 4; g++) begin
        group[g] = port_mask_t'({rand32(), rand32()});
        if (group[g] == '0) group[g][0] = 1'b1;
      end
      mark_cfg_next = random_marking();
      mark_cfg_due  = 1'b1;
      limit_percent = chance(50) ? 0 : int'(rand_below(30));
    end
    plan = idle_plan();
    if (chance(enq_percent)) begin
      plan.enq = 1'b1;
      plan.cls = class_t'(rand_below(class_span));
      if (chance(multicast_percent)) begin
        plan.bitmap = chance(80) ? group[rand_below(4)] : port_mask_t'({rand32(), rand32()});
        if (plan.bitmap == '0) plan.bitmap[rand_below(NumPorts)] = 1'b1;
      end else begin
        plan.bitmap = port_mask_t'(1) << rand_below(NumPorts);
      end
    end
    if (chance(match_percent)) begin
      int start;
      start = rand_below(NumPorts);
      for (int k = 0; k < NumPorts; k++) begin
        int j;
        j = (start + k) % NumPorts;
        if (voq_total(j) != 0 && active_now[j]) begin
          plan.match = 1'b1;
          plan.out   = port_t'(j);
          break;
        end
      end
    end
    plan.ext_all = chance(50);
    if (ones(flushing_now) < 2 && chance(flush_percent)) begin
      plan.flush_start = port_mask_t'(1) << rand_below(NumPorts);
    end
    if (!inject_pending && chance(3)) plan.inject = 1'b1;
    if (index == random_total / 2) plan.reset_phase = int'(rand_below(SlotCycles));
    // keys change in the commit phase, often to equal values
    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (chance(5)) begin
          case (rand_below(
              4
          ))
            0: next_key[j][c] = '0;
            1: next_key[j][c] = key_t'(19'h0_4000);
            2: next_key[j][c] = key_t'(19'h0_4001);
            default: next_key[j][c] = key_t'(rand32());
          endcase
        end
      end
    end
    return plan;
  endfunction

  // next slot of the script, running calls on the way
  function automatic logic next_plan(output plan_t plan);
    while (script.size() != 0) begin
      step_t step;
      step = script[0];
      case (step.kind)
        StepSlot: begin
          void'(script.pop_front());
          plan = step.plan;
          if (plan.match_if_busy) plan.match = (voq_total(int'(plan.out)) != 0);
          return 1'b1;
        end
        StepDrain, StepWaitFlush: begin
          for (int j = 0; j < NumPorts; j++) begin
            if (step.kind == StepDrain && voq_total(j) != 0 && active_now[j] && !fenced) begin
              plan = match_plan(j);
              plan.ext_all = 1'b1;
              return 1'b1;
            end
          end
          if (flushing_now != '0) begin
            plan = idle_plan();
            return 1'b1;
          end
          void'(script.pop_front());
        end
        StepRandom: begin
          if (random_left == 0) begin
            random_total = step.count;
            random_left  = step.count;
          end
          plan = random_plan();
          random_left--;
          if (random_left == 0) void'(script.pop_front());
          return 1'b1;
        end
        default: begin
          void'(script.pop_front());
          run_call(step.call);
        end
      endcase
    end
    plan = idle_plan();
    return 1'b0;
  endfunction

  initial begin
    int seed;
    int slots;
    int mark_slots;
    int draw_slots;
    plan_t plan;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", slots)) slots = 4000;
    if (!$value$plusargs("mark_slots=%d", mark_slots)) mark_slots = 2000;
    if (!$value$plusargs("draw_slots=%d", draw_slots)) draw_slots = DrawMinimum;
    rng_state = longint'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd1;
    errors = 0;
    random_left = 0;
    cfg.active = '0;
    cfg.active.out_enable = '1;
    cfg.out_active = '1;
    flush.flushing = '0;
    ecc_link.fenced = 1'b0;
    clear_keys();
    weight.class_key = next_key;
    slot_index = 0;
    draw_reach = -1;
    draw_idle = 0;
    draw_last_a = 1'b0;
    draw_last_c = 1'b0;
    draw_seen = '{default: 0};
    mark_window = 1'b0;
    mark_cfg_due = 1'b0;
    limit.at_limit = '0;
    // the scripts before the marking cases run at the reset values, with limit bits set
    drive_marking(reset_marking());
    limit_percent = 30;
    model_clear();

    script_r1(5 % NumPorts);
    script_short_queues(3 % NumPorts, 4 % NumPorts);
    script_flush_unicast(2 % NumPorts, 3 % NumPorts);
    script_flush_multicast(4 % NumPorts, 6 % NumPorts);
    script_sbe_banks(1 % NumPorts, 2 % NumPorts);
    script_flush_ecc(6 % NumPorts, 7 % NumPorts);
    script_ecc(2 % NumPorts);
    script_mark_ramp(3 % NumPorts, 4, 3, 2, 0);
    script_mark_ramp(5 % NumPorts, 1, 0, 3, 2);
    script_mark_ramp(0, 7, 6, 0, 3);
    script_mark_multicast(2);
    script_mark_limit(6 % NumPorts, 3);
    script_mark_wide(7 % NumPorts, 5, 300);
    add_step(StepRandom, CallClearKeys, slots);
    add_drain();
    script_mark_window(6, mark_slots);

    do_reset(4);
    check_lengths("after reset", '0, -1);
    while (next_plan(plan)) do_slot(plan);
    check_lengths("end", '0, -1);
    mark_check_draws(draw_slots);

    $display("binds %0d, extension candidates %0d taken %0d, multicast cells %0d", stat_binds,
             stat_ext, stat_ext_taken, stat_multicast);
    $display("same-slot enqueue and dequeue on lists of 1..3: %0d %0d %0d",
             stat_short_same_slot[1], stat_short_same_slot[2], stat_short_same_slot[3]);
    $display("binds past an empty higher-key class %0d, refill errors %0d, resets %0d",
             stat_class_skip, stat_refill_errors, stat_resets);
    $display("binds decided by the age bit of the class served in the slot before %0d",
             stat_served_age);
    $display(
        "flushes %0d, walk steps %0d, walk and service of one cell in a slot %0d, fenced reports %0d",
        stat_flushes, stat_walks, stat_walk_same_slot, stat_fenced_reports);

    $display(
        "marks %0d of %0d copies, ramp at MIN %0d, at MIN + 2^SPAN - 1 %0d, at MIN + 2^SPAN %0d",
        stat_marks, stat_mark_judged, stat_mark_at_min, stat_mark_ramp_top, stat_mark_above);
    $display(
        "mark cases: marking off %0d, SPAN over 12 %0d, SPAN + PEXP over 16 %0d, limit bit alone %0d, multicast split %0d, multicast in the ramp %0d",
        stat_mark_off, stat_mark_wide_span, stat_mark_wide_draw, stat_mark_limit, stat_mark_split,
        stat_mark_multicast_ramp);

    // the directed cases and the random mix must have exercised every path
    if (stat_r1 == 0 || stat_sbe == 0 || stat_dbe == 0 || stat_resets < 3) begin
      fail("a directed case did not run");
    end
    if (stat_flushes == 0 || stat_walk_same_slot == 0 || stat_fenced_reports == 0 ||
        stat_walk_sbe == 0 || stat_walk_dbe == 0 || stat_sbe_banks == 0) begin
      fail("a flush case did not run");
    end
    if (stat_refill_errors < 3) fail("too few injected errors read back");
    if (stat_ext_taken == 0 || stat_class_skip == 0 || stat_multicast == 0 || stat_served_age == 0)
      fail("random mix too narrow");
    for (int k = 1; k < 4; k++) if (stat_short_same_slot[k] == 0) fail("short list case missing");
    if (stat_marks == 0 || stat_mark_at_min == 0 || stat_mark_ramp_top == 0 || stat_mark_above == 0)
      fail("a bound of the mark ramp was not judged");
    if (stat_mark_off == 0 || stat_mark_wide_span == 0 || stat_mark_wide_draw == 0 ||
        stat_mark_limit == 0 || stat_mark_split == 0 || stat_mark_multicast_ramp == 0)
      fail("a marking case did not run");
    if (stat_mark_checks < 2) fail("the mark rates were not measured");

    if (errors != 0) $fatal(1, "FAIL seed %0d with %0d errors", seed, errors);
    $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
