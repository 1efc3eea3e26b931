module mv_admission_formal
  import mv_pkg::*;
(
    input logic clk,
    input logic request_any,
    input class_t class_any,
    input logic init_any,
    input ptr_t init_ptr_any,
    input refcount_t init_count_any,
    input logic release_any,
    input ptr_t release_ptr_any,
    input logic dec_any,
    input ptr_t dec_ptr_any,
    input refcount_t dec_count_any,
    input logic flush_any,
    input ptr_t flush_ptr_any,
    input logic discard_any,
    input ptr_t discard_ptr_any,
    input logic [NumClasses-1:0][LenWidth-1:0] reserved_any,
    input logic [NumClasses-1:0][LenWidth-1:0] headroom_any,
    input logic [NumClasses-1:0][AlphaWidth-1:0] alpha_any,
    input logic [NumClasses-1:0] lossless_any,
    input logic [LenWidth-1:0] hysteresis_any
);

  localparam int UseWindow = SlotCycles;
  localparam int ReturnWindow = 2 * SlotCycles;
  localparam int CountWidth = 3;
  localparam int FreesWidth = 3;
  localparam int DiscardGap = 4;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [FreesWidth-1:0] frees_t;

  logic rst_n = 1'b0;
  phase_t phase_q = '0;

  // reset in the first cycle only
  always_ff @(posedge clk) rst_n <= 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_q + phase_t'(1);
  end

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_alloc_if alloc ();
  mv_refcnt_if refcnt ();
  mv_ecc_link_if ecc_link ();
  mv_err_if err ();
  mv_sched_if sched ();
  mv_stats_if stats ();
  mv_limit_if limit ();
  logic [NumClasses-1:0] xoff;

  assign slot.phase = phase_q;
  assign slot.slot_start = (phase_q == '0);
  assign slot.slot_count = '0;

  // configuration chosen once, during reset
  logic [NumClasses-1:0][LenWidth-1:0] reserved_q;
  logic [NumClasses-1:0][LenWidth-1:0] headroom_q;
  logic [NumClasses-1:0][AlphaWidth-1:0] alpha_q;
  logic [NumClasses-1:0] lossless_q;
  logic [LenWidth-1:0] hysteresis_q;
  cfg_t active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= reserved_any;
      headroom_q <= headroom_any;
      alpha_q <= alpha_any;
      lossless_q <= lossless_any;
      hysteresis_q <= hysteresis_any;
    end
  end

  always_comb begin
    active = '0;
    for (int c = 0; c < NumClasses; c++) begin
      active.reserved_min[c] = reserved_q[c];
      active.headroom[c] = headroom_q[c];
      active.alpha[c] = alpha_q[c];
    end
    active.lossless = lossless_q;
    active.xon_hysteresis = hysteresis_q;
  end

  assign cfg.active = active;
  assign cfg.out_active = active.out_enable;

  // no memory errors and no injection
  assign ecc_link.sbe_count = '0;
  assign ecc_link.dbe = 1'b0;
  assign ecc_link.dbe_addr = '0;
  assign err.inject_valid = 1'b0;
  assign err.inject_input = '0;
  assign err.inject_mem = MemFreeList;
  assign err.inject_double = 1'b0;

  mv_admission #(
      .Index(0)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot),
      .cfg     (cfg),
      .alloc   (alloc),
      .refcnt  (refcnt),
      .ecc_link(ecc_link),
      .err     (err),
      .sched   (sched),
      .stats   (stats),
      .limit   (limit),
      .xoff    (xoff)
  );

  // pointers held by the harness, allocated and not yet counted, or counted
  logic [CellsPerInput-1:0] allocated_q;
  count_t count_q[CellsPerInput];
  logic [CellsPerInput-1:0] held;
  len_t held_count;

  always_comb begin
    held_count = '0;
    for (int p = 0; p < CellsPerInput; p++) begin
      held[p] = allocated_q[p] || count_q[p] != '0;
      held_count = held_count + len_t'(held[p]);
    end
  end

  // allocation requests, one per slot at most and none in the first slot after
  // reset, because the class thresholds are registered from the reset state
  logic [$clog2(SlotCycles)-1:0] gap_q;
  logic [AllocLatency-1:0] request_q;
  class_t request_class_q[AllocLatency];
  class_t class_q[CellsPerInput];

  assign alloc.req = rst_n && request_any && gap_q == '0;
  assign alloc.req_class = class_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= ($clog2(SlotCycles))'(SlotCycles - 1);
      request_q <= '0;
    end else begin
      if (alloc.req) gap_q <= ($clog2(SlotCycles))'(SlotCycles - 1);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;
      request_q <= {request_q[AllocLatency-2:0], alloc.req};
    end
  end

  always_ff @(posedge clk) begin
    request_class_q[0] <= alloc.req_class;
    for (int stage = 1; stage < AllocLatency; stage++) begin
      request_class_q[stage] <= request_class_q[stage-1];
    end
    if (alloc.rsp_valid && alloc.rsp_ok) class_q[alloc.rsp_ptr] <= request_class_q[AllocLatency-1];
  end

  // init or release in the enqueue phase, decrement in the dequeue phase, and
  // at most one flush decrement per slot in any phase
  logic at_enqueue;
  logic at_dequeue;
  logic flushed_in_slot_q;
  refcount_t flush_room;

  assign at_enqueue = rst_n && phase_q == phase_t'(PhEnqueue);
  assign at_dequeue = rst_n && phase_q == phase_t'(PhDequeue);

  always_comb begin
    refcnt.init_valid = at_enqueue && init_any && allocated_q[init_ptr_any]
        && init_count_any != '0 && init_count_any <= refcount_t'(NumPorts);
    refcnt.init_ptr = init_ptr_any;
    refcnt.init_count = init_count_any;
    refcnt.release_valid = at_enqueue && !init_any && release_any
        && allocated_q[release_ptr_any];
    refcnt.release_ptr = release_ptr_any;
    refcnt.dec_valid = at_dequeue && dec_any && count_q[dec_ptr_any] != '0
        && dec_count_any != '0 && dec_count_any <= refcount_t'(count_q[dec_ptr_any]);
    refcnt.dec_ptr = dec_ptr_any;
    refcnt.dec_count = dec_count_any;
    // the copies left after a service decrement of the same cell in this cycle
    flush_room = refcount_t'(count_q[flush_ptr_any]);
    if (refcnt.dec_valid && dec_ptr_any == flush_ptr_any) flush_room = flush_room - dec_count_any;
    refcnt.flush_valid = rst_n && flush_any && !flushed_in_slot_q && flush_room != '0;
    refcnt.flush_ptr = flush_ptr_any;
  end

  // discards of allocated cells in any phase, at least DiscardGap cycles apart
  logic [$clog2(DiscardGap)-1:0] discard_gap_q;

  always_comb begin
    alloc.discard_valid = rst_n && discard_any && discard_gap_q == '0
        && allocated_q[discard_ptr_any]
        && !(refcnt.init_valid && refcnt.init_ptr == discard_ptr_any)
        && !(refcnt.release_valid && refcnt.release_ptr == discard_ptr_any);
    alloc.discard_ptr = discard_ptr_any;
    alloc.discard_class = class_q[discard_ptr_any];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) discard_gap_q <= '0;
    else if (alloc.discard_valid) discard_gap_q <= ($clog2(DiscardGap))'(DiscardGap - 1);
    else if (discard_gap_q != '0) discard_gap_q <= discard_gap_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || phase_q == phase_t'(SlotCycles - 1)) flushed_in_slot_q <= 1'b0;
    else if (refcnt.flush_valid) flushed_in_slot_q <= 1'b1;
  end

  // cells freed in this cycle, by a release, a discard, the last service
  // decrement or the last flushed copy
  logic dec_frees;
  logic flush_frees;
  frees_t freed;

  assign dec_frees = refcnt.dec_valid
      && dec_count_any == refcount_t'(count_q[dec_ptr_any])
      && !(refcnt.flush_valid && flush_ptr_any == dec_ptr_any);
  assign flush_frees = refcnt.flush_valid && flush_room == refcount_t'(1);
  assign freed = frees_t'(refcnt.release_valid) + frees_t'(alloc.discard_valid) + frees_t'(dec_frees)
      + frees_t'(flush_frees);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_q <= '0;
      count_q <= '{default: '0};
    end else begin
      if (alloc.rsp_valid && alloc.rsp_ok) allocated_q[alloc.rsp_ptr] <= 1'b1;
      if (refcnt.init_valid) begin
        allocated_q[refcnt.init_ptr] <= 1'b0;
        count_q[refcnt.init_ptr] <= count_t'(refcnt.init_count);
      end
      if (refcnt.release_valid) allocated_q[refcnt.release_ptr] <= 1'b0;
      if (alloc.discard_valid) allocated_q[alloc.discard_ptr] <= 1'b0;
      if (refcnt.dec_valid)
        count_q[refcnt.dec_ptr] <= count_q[refcnt.dec_ptr] - count_t'(refcnt.dec_count);
      if (refcnt.flush_valid) count_q[refcnt.flush_ptr] <= count_t'(flush_room) - count_t'(1);
    end
  end

  // recent frees
  frees_t freed_q[ReturnWindow];
  len_t freed_recent;
  len_t freed_returning;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_q <= '{default: '0};
    end else begin
      freed_q[0] <= freed;
      for (int age = 1; age < ReturnWindow; age++) freed_q[age] <= freed_q[age-1];
    end
  end

  always_comb begin
    freed_recent = '0;
    freed_returning = '0;
    for (int age = 0; age < ReturnWindow; age++) begin
      if (age < UseWindow) freed_recent = freed_recent + len_t'(freed_q[age]);
      freed_returning = freed_returning + len_t'(freed_q[age]);
    end
  end

  // freed pointers on their way back to the free list
  logic [CellsPerInput-1:0] returning_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returning_q <= '0;
    end else begin
      if (refcnt.release_valid) returning_q[refcnt.release_ptr] <= 1'b1;
      if (alloc.discard_valid) returning_q[alloc.discard_ptr] <= 1'b1;
      if (dec_frees) returning_q[refcnt.dec_ptr] <= 1'b1;
      if (flush_frees) returning_q[refcnt.flush_ptr] <= 1'b1;
      if (dut.push_valid) returning_q[dut.push_ptr] <= 1'b0;
    end
  end

  // room for an allocation, sampled at the request
  logic [AllocLatency-1:0] room_q;
  logic room;

  assign room = 32'(held_count) + 32'(freed_returning) < CellsPerInput
      && 32'(reserved_q[alloc.req_class]) >= CellsPerInput;

  always_ff @(posedge clk) begin
    if (!rst_n) room_q <= '0;
    else room_q <= {room_q[AllocLatency-2:0], alloc.req && room};
  end

  // ownership, answer timing, buffer use and the free list
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (alloc.rsp_valid == request_q[AllocLatency-1]);
      assert (!(alloc.rsp_valid && alloc.rsp_ok) || !held[alloc.rsp_ptr]);
      assert (stats.buf_used[0] >= held_count);
      assert (32'(stats.buf_used[0]) <= 32'(held_count) + 32'($countones(request_q))
          + 32'(freed_recent));
      assert (!room_q[AllocLatency-1] || (alloc.rsp_valid && alloc.rsp_ok));
      assert (!sched.fenced[0]);
      assert (!dut.push_valid || returning_q[dut.push_ptr]);
      assert (freed_returning != '0 || returning_q == '0);
      for (int c = 0; c < NumClasses; c++) assert (lossless_q[c] || !xoff[c]);
      assert (!stats.lossless_drop[0] || (alloc.rsp_valid && !alloc.rsp_ok));
    end
  end

  // the pointer granted in the cycle before, for a discard at the earliest
  logic answered_q;
  ptr_t answered_ptr_q;

  always_ff @(posedge clk) begin
    answered_q <= rst_n && alloc.rsp_valid && alloc.rsp_ok;
    answered_ptr_q <= alloc.rsp_ptr;
  end

  // reachability of the checked cases
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (refcnt.dec_valid && refcnt.dec_count < refcount_t'(count_q[refcnt.dec_ptr]));
      cover (room_q[AllocLatency-1] && held_count != '0 && freed_returning != '0);
      cover (alloc.rsp_valid && !alloc.rsp_ok);
      cover (dut.push_valid);
      cover (refcnt.flush_valid && refcnt.dec_valid && refcnt.flush_ptr == refcnt.dec_ptr
          && flush_frees);
      cover (flush_frees && held_count != '0);
      cover (xoff != '0);
      cover (stats.lossless_drop[0]);
      cover (alloc.discard_valid && refcnt.release_valid);
      cover (alloc.discard_valid && dut.rc_free_valid && refcnt.release_valid);
      cover (alloc.discard_valid && answered_q && alloc.discard_ptr == answered_ptr_q);
    end
  end

endmodule
