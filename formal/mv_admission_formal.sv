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
    input logic [NumClasses-1:0][LenWidth-1:0] reserved_any
);

  localparam int UseWindow = SlotCycles;
  localparam int ReturnWindow = 2 * SlotCycles;
  localparam int CountWidth = 3;

  typedef logic [CountWidth-1:0] count_t;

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
  logic [NumClasses-1:0] xoff;

  assign slot.phase = phase_q;
  assign slot.slot_start = (phase_q == '0);
  assign slot.slot_count = '0;

  // configuration chosen once, during reset
  logic [NumClasses-1:0][LenWidth-1:0] reserved_q;
  cfg_t active;

  always_ff @(posedge clk) begin
    if (!rst_n) reserved_q <= reserved_any;
  end

  always_comb begin
    active = '0;
    for (int c = 0; c < NumClasses; c++) active.reserved_min[c] = reserved_q[c];
  end

  assign cfg.active = active;

  // no memory errors and no injection
  assign ecc_link.sbe_count = '0;
  assign refcnt.flush_valid = 1'b0;
  assign refcnt.flush_ptr = '0;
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

  // init or release in the enqueue phase, decrement in the dequeue phase
  logic at_enqueue;
  logic at_dequeue;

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
  end

  logic freed;

  assign freed = refcnt.release_valid
      || (refcnt.dec_valid && dec_count_any == refcount_t'(count_q[dec_ptr_any]));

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
      if (refcnt.dec_valid)
        count_q[refcnt.dec_ptr] <= count_q[refcnt.dec_ptr] - count_t'(refcnt.dec_count);
    end
  end

  // recent frees
  logic [ReturnWindow-1:0] freed_q;
  len_t freed_recent;
  len_t freed_returning;

  always_ff @(posedge clk) begin
    if (!rst_n) freed_q <= '0;
    else freed_q <= {freed_q[ReturnWindow-2:0], freed};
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
  ptr_t freed_ptr;

  assign freed_ptr = refcnt.release_valid ? refcnt.release_ptr : refcnt.dec_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returning_q <= '0;
    end else begin
      if (freed) returning_q[freed_ptr] <= 1'b1;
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
    end
  end

  // reachability of the checked cases
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (refcnt.dec_valid && refcnt.dec_count < refcount_t'(count_q[refcnt.dec_ptr]));
      cover (room_q[AllocLatency-1] && held_count != '0 && freed_returning != '0);
      cover (alloc.rsp_valid && !alloc.rsp_ok);
      cover (dut.push_valid);
    end
  end

endmodule
