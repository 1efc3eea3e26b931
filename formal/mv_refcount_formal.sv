module mv_refcount_formal
  import mv_pkg::*;
(
    input logic clk,
    input logic init_any,
    input ptr_t init_ptr_any,
    input refcount_t init_count_any,
    input logic dec_any,
    input ptr_t dec_ptr_any,
    input refcount_t dec_count_any,
    input logic flush_any,
    input ptr_t flush_ptr_any
);

  localparam int CountWidth = 3;

  typedef logic [CountWidth-1:0] count_t;

  logic   rst_n = 1'b0;
  phase_t phase_q = '0;

  // reset in the first cycle only
  always_ff @(posedge clk) rst_n <= 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_q + phase_t'(1);
  end

  logic init_valid;
  logic dec_valid;
  logic flush_valid;
  logic free_valid;
  ptr_t free_ptr;
  logic single_error;
  logic double_error;
  ptr_t error_addr;
  logic underflow;
  logic flush_overflow;

  mv_refcount dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_valid    (init_valid),
      .init_ptr      (init_ptr_any),
      .init_count    (init_count_any),
      .dec_valid     (dec_valid),
      .dec_ptr       (dec_ptr_any),
      .dec_count     (dec_count_any),
      .flush_valid   (flush_valid),
      .flush_ptr     (flush_ptr_any),
      .inject_arm    (1'b0),
      .inject_double (1'b0),
      .free_valid    (free_valid),
      .free_ptr      (free_ptr),
      .single_error  (single_error),
      .double_error  (double_error),
      .error_addr    (error_addr),
      .underflow     (underflow),
      .flush_overflow(flush_overflow)
  );

  // queued copies of every cell, and the cells whose last copy has gone
  count_t copies_q[CellsPerInput];
  logic [CellsPerInput-1:0] freeing_q;
  logic flushed_in_slot_q;
  refcount_t flush_room;

  // init in the enqueue phase for a cell with no count, decrement in the
  // dequeue phase, at most one flush decrement per slot in any phase, which
  // may meet the init of its own cell
  always_comb begin
    init_valid = rst_n && phase_q == phase_t'(PhEnqueue) && init_any
        && copies_q[init_ptr_any] == '0 && !freeing_q[init_ptr_any]
        && init_count_any != '0 && init_count_any <= refcount_t'(NumPorts);
    dec_valid = rst_n && phase_q == phase_t'(PhDequeue) && dec_any
        && dec_count_any != '0 && dec_count_any <= refcount_t'(copies_q[dec_ptr_any]);
    flush_room = (init_valid && init_ptr_any == flush_ptr_any) ?
        init_count_any : refcount_t'(copies_q[flush_ptr_any]);
    if (dec_valid && dec_ptr_any == flush_ptr_any) flush_room = flush_room - dec_count_any;
    flush_valid = rst_n && flush_any && !flushed_in_slot_q && flush_room != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || phase_q == phase_t'(SlotCycles - 1)) flushed_in_slot_q <= 1'b0;
    else if (flush_valid) flushed_in_slot_q <= 1'b1;
  end

  logic dec_frees;
  logic flush_frees;

  assign dec_frees = dec_valid && dec_count_any == refcount_t'(copies_q[dec_ptr_any])
      && !(flush_valid && flush_ptr_any == dec_ptr_any);
  assign flush_frees = flush_valid && flush_room == refcount_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copies_q  <= '{default: '0};
      freeing_q <= '0;
    end else begin
      if (free_valid) freeing_q[free_ptr] <= 1'b0;
      if (init_valid) copies_q[init_ptr_any] <= count_t'(init_count_any);
      if (dec_valid) copies_q[dec_ptr_any] <= copies_q[dec_ptr_any] - count_t'(dec_count_any);
      if (flush_valid) copies_q[flush_ptr_any] <= count_t'(flush_room) - count_t'(1);
      if (dec_frees) freeing_q[dec_ptr_any] <= 1'b1;
      if (flush_frees) freeing_q[flush_ptr_any] <= 1'b1;
    end
  end

  // a cell is freed once, after its last copy, and never below zero
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_free_after_last : assert (!free_valid || freeing_q[free_ptr]);
      a_no_underflow : assert (!underflow);
      a_hold_room : assert (!flush_overflow);
      a_no_error : assert (!single_error && !double_error);
    end
  end

  // strengthening invariants, the unit checker's and the hold timing
  logic [CellsPerInput-1:0] model_match;

  always_comb begin
    for (int p = 0; p < CellsPerInput; p++) begin
      model_match[p] = dut.u_refcount_checker.freeing_q[p] == freeing_q[p]
          && dut.u_refcount_checker.live_q[p] == (copies_q[p] != '0)
          && (copies_q[p] == '0 || dut.u_refcount_checker.expected_q[p] == refcount_t'(copies_q[p]))
          && int'(copies_q[p]) <= NumPorts;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_model : assert (&model_match);
      a_amounts :
      assert ((!dut.stage1_q.valid || int'(dut.stage1_q.amount) <= NumPorts)
          && (!dut.stage2_q.valid || int'(dut.stage2_q.amount) <= NumPorts));
      a_hold_phase :
      assert (!dut.flush_held_q || (flushed_in_slot_q
          && (phase_q == phase_t'(PhEnqueue + 1) || phase_q == phase_t'(PhDequeue + 1))));
      a_not_injected : assert (!dut.u_refcount_checker.injected_q);
      a_flight_active : assert (dut.u_refcount_checker.g_counts.flight_active);
      a_flight_amounts : assert (dut.u_refcount_checker.g_counts.flight_amounts);
      a_flight_order : assert (dut.u_refcount_checker.g_counts.flight_order);
      a_free_last : assert (dut.u_refcount_checker.g_counts.free_last);
      a_clean_state : assert (dut.u_refcount_checker.g_counts.clean_state);
      a_stage2_hits : assert (dut.u_refcount_checker.g_counts.stage2_hits);
      a_stage2_forward : assert (dut.u_refcount_checker.g_counts.stage2_forward);
      a_stage2_read : assert (dut.u_refcount_checker.g_counts.stage2_read);
      a_stage1_read : assert (dut.u_refcount_checker.g_counts.stage1_read);
      a_written1_word : assert (dut.u_refcount_checker.g_counts.written1_word);
      a_cell_count : assert (&dut.u_refcount_checker.g_counts.cell_count);
      a_cell_clean : assert (&dut.u_refcount_checker.g_counts.cell_clean);
      a_cell_state : assert (&dut.u_refcount_checker.g_counts.cell_state);
      a_cell_freeing : assert (&dut.u_refcount_checker.g_counts.cell_freeing);
    end
  end

  // reachability of the merge and of a cell reused after its free
  logic [CellsPerInput-1:0] reused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reused_q <= '0;
    else if (free_valid) reused_q[free_ptr] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_merge_frees :
      cover (flush_valid && dec_valid && flush_ptr_any == dec_ptr_any && flush_frees);
      c_flush_frees : cover (flush_frees && !dec_valid);
      c_parts : cover (dec_valid && dec_count_any < refcount_t'(copies_q[dec_ptr_any]));
      c_reused : cover (init_valid && reused_q[init_ptr_any]);
      c_reused_freed : cover (free_valid && reused_q[free_ptr]);
      c_init_flush : cover (init_valid && flush_valid && init_ptr_any == flush_ptr_any);
    end
  end

endmodule
