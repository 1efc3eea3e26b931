module mv_refcount_checker
  import mv_pkg::*;
#(
    parameter int CodeWidth = 11
) (
    input logic clk,
    input logic rst_n,
    input logic init_valid,
    input ptr_t init_ptr,
    input refcount_t init_count,
    input logic dec_valid,
    input ptr_t dec_ptr,
    input refcount_t dec_count,
    input logic flush_valid,
    input ptr_t flush_ptr,
    input logic inject_arm,
    input logic free_valid,
    input ptr_t free_ptr,
    input logic single_error,
    input logic double_error,
    input logic underflow,
    input logic flush_overflow,
    /* verilator lint_off UNUSEDSIGNAL */
    // pipeline state, read only in builds of at most 64 cells
    input logic inject_armed,
    input logic held,
    input ptr_t held_ptr,
    input logic stage1_valid,
    input logic stage1_dec,
    input ptr_t stage1_ptr,
    input refcount_t stage1_amount,
    input logic stage2_valid,
    input logic stage2_dec,
    input ptr_t stage2_ptr,
    input refcount_t stage2_amount,
    input logic stage3_valid,
    input ptr_t stage3_ptr,
    input refcount_t stage3_count,
    input logic stage3_free,
    input logic written1_valid,
    input ptr_t written1_ptr,
    input refcount_t written1_count,
    input refcount_t written2_count,
    input refcount_t stage2_ram_count,
    input logic stage2_single_error,
    input logic stage2_double_error,
    input logic stage2_hit3,
    input logic stage2_hit1,
    input logic stage2_hit2,
    input logic [CodeWidth-1:0] read_code,
    input logic [CodeWidth-1:0] slots[CellsPerInput]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // expected count of every cell, from its init less every decrement issued
  refcount_t expected_q[CellsPerInput];
  logic [CellsPerInput-1:0] live_q;
  logic [CellsPerInput-1:0] freeing_q;
  logic injected_q;

  // a flush decrement may meet a decrement or the init of its own cell, and applies after it
  refcount_t dec_left;
  refcount_t flush_base;
  refcount_t flush_left;
  logic dec_same;
  logic init_same;

  assign dec_same   = dec_valid && flush_valid && dec_ptr == flush_ptr;
  assign init_same  = init_valid && flush_valid && init_ptr == flush_ptr;
  assign dec_left   = expected_q[dec_ptr] - dec_count;
  assign flush_base = init_same ? init_count : expected_q[flush_ptr];
  assign flush_left = flush_base - refcount_t'(1) - (dec_same ? dec_count : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      freeing_q <= '0;
      injected_q <= 1'b0;
    end else begin
      if (free_valid) freeing_q[free_ptr] <= 1'b0;
      if (init_valid) begin
        expected_q[init_ptr] <= init_count;
        live_q[init_ptr] <= init_count != '0;
        freeing_q[init_ptr] <= 1'b0;
      end
      if (dec_valid && !dec_same) begin
        expected_q[dec_ptr] <= dec_left;
        if (dec_left == '0) begin
          live_q[dec_ptr] <= 1'b0;
          freeing_q[dec_ptr] <= 1'b1;
        end
      end
      if (flush_valid) begin
        expected_q[flush_ptr] <= flush_left;
        if (flush_left == '0) begin
          live_q[flush_ptr] <= 1'b0;
          freeing_q[flush_ptr] <= 1'b1;
        end
      end
      if (inject_arm) injected_q <= 1'b1;
    end
  end

  // requests on counted cells only, and no decrement past the count
  logic init_idle;
  logic dec_counted;
  logic flush_counted;
  logic free_expected;

  assign init_idle = !init_valid || (!live_q[init_ptr] && !freeing_q[init_ptr]);
  assign dec_counted = !dec_valid || (live_q[dec_ptr] && dec_count != '0
      && dec_count <= expected_q[dec_ptr]);
  assign flush_counted = !flush_valid || ((live_q[flush_ptr] || init_same)
      && flush_base > (dec_same ? dec_count : '0));
  assign free_expected = !free_valid || injected_q || freeing_q[free_ptr];

  // immediate forms, also taken by the formal flow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_free_expected : assert (free_expected);
      a_count_floor : assert (injected_q || !underflow);
      a_hold_room : assert (!flush_overflow);
      a_no_error : assert (injected_q || (!single_error && !double_error));
    end
  end

  // Pipeline invariants for builds of up to 64 cells. They relate every
  // counted cell's word, and the operations in flight on it, to its expected
  // count, and the formal harness asserts each of them.
  if (CellsPerInput <= 64) begin : g_counts
    localparam int Cells = CellsPerInput;

    refcount_t ram_count[Cells];
    logic ram_single[Cells];
    logic ram_double[Cells];

    for (genvar p = 0; p < Cells; p++) begin : g_word
      mv_secded_dec #(
          .DataWidth(RefCountWidth)
      ) u_decoder (
          .code        (slots[p]),
          .data        (ram_count[p]),
          .single_error(ram_single[p]),
          .double_error(ram_double[p])
      );
    end

    // the count each cell will hold once every operation in flight is applied
    logic [Cells-1:0] active;
    logic [Cells-1:0] init_pending;
    refcount_t folded[Cells];

    always_comb begin
      for (int p = 0; p < Cells; p++) begin
        refcount_t count;
        active[p] = live_q[p] || freeing_q[p];
        init_pending[p] = (stage1_valid && !stage1_dec && stage1_ptr == ptr_t'(p))
            || (stage2_valid && !stage2_dec && stage2_ptr == ptr_t'(p));
        count = (stage3_valid && stage3_ptr == ptr_t'(p)) ? stage3_count : ram_count[p];
        if (stage2_valid && stage2_ptr == ptr_t'(p)) begin
          count = stage2_dec ? count - stage2_amount : stage2_amount;
        end
        if (stage1_valid && stage1_ptr == ptr_t'(p)) begin
          count = stage1_dec ? count - stage1_amount : stage1_amount;
        end
        if (held && held_ptr == ptr_t'(p)) count = count - refcount_t'(1);
        folded[p] = count;
      end
    end

    // operations in flight
    logic flight_active;
    logic flight_amounts;
    logic flight_order;
    logic free_last;
    logic clean_state;

    assign flight_active = (!stage1_valid || active[stage1_ptr])
        && (!stage2_valid || active[stage2_ptr]) && (!stage3_valid || active[stage3_ptr])
        && (!held || live_q[held_ptr] || freeing_q[held_ptr]);
    assign flight_amounts = (!stage1_valid || !stage1_dec || stage1_amount != '0)
        && (!stage2_valid || !stage2_dec || stage2_amount != '0);
    assign flight_order = (!stage1_valid || stage1_dec
        || (!(stage2_valid && stage2_ptr == stage1_ptr)
        && !(stage3_valid && stage3_ptr == stage1_ptr)))
        && (!stage2_valid || stage2_dec || !(stage3_valid && stage3_ptr == stage2_ptr));
    assign free_last = !stage3_free || (stage3_valid && freeing_q[stage3_ptr]
        && !(stage1_valid && stage1_ptr == stage3_ptr)
        && !(stage2_valid && stage2_ptr == stage3_ptr) && !(held && held_ptr == stage3_ptr));
    assign clean_state = !inject_armed;

    // merge inputs of the operation in stage 2, and the read of the one in stage 1
    logic stage2_hits;
    logic stage2_forward;
    logic stage2_read;
    logic stage1_read;
    logic written1_word;

    assign stage2_hits = !stage2_valid
        || (stage2_hit3 == (stage3_valid && stage3_ptr == stage2_ptr)
        && stage2_hit1 == (written1_valid && written1_ptr == stage2_ptr));
    assign stage2_forward = !(stage2_valid && stage2_dec && stage2_hit2 && !stage2_hit1
        && !stage2_hit3) || ram_count[stage2_ptr] == written2_count;
    assign stage2_read = !(stage2_valid && stage2_dec && !stage2_hit1 && !stage2_hit2
        && !stage2_hit3) || (stage2_ram_count == ram_count[stage2_ptr]
        && !stage2_single_error && !stage2_double_error);
    assign stage1_read = !(stage1_valid && stage1_dec && !(written1_valid
        && written1_ptr == stage1_ptr)) || read_code == slots[stage1_ptr];
    assign written1_word = !written1_valid || (ram_count[written1_ptr] == written1_count
        && !ram_single[written1_ptr] && !ram_double[written1_ptr]);

    // every counted cell
    logic [Cells-1:0] cell_count;
    logic [Cells-1:0] cell_clean;
    logic [Cells-1:0] cell_state;
    logic [Cells-1:0] cell_freeing;

    always_comb begin
      for (int p = 0; p < Cells; p++) begin
        logic in_flight;
        in_flight = (stage1_valid && stage1_dec && stage1_ptr == ptr_t'(p))
            || (stage2_valid && stage2_dec && stage2_ptr == ptr_t'(p))
            || (held && held_ptr == ptr_t'(p));
        cell_count[p] = !active[p] || folded[p] == expected_q[p];
        cell_clean[p] = !active[p] || init_pending[p]
            || (stage3_valid && stage3_ptr == ptr_t'(p)) || (!ram_single[p] && !ram_double[p]);
        cell_state[p] = !(live_q[p] && freeing_q[p]) && (!live_q[p] || expected_q[p] != '0)
            && (!freeing_q[p] || expected_q[p] == '0);
        cell_freeing[p] = !freeing_q[p] || in_flight
            || (stage3_free && stage3_valid && stage3_ptr == ptr_t'(p));
      end
    end

    logic invariants;

    assign invariants = injected_q || (flight_active && flight_amounts && flight_order
        && free_last && clean_state && stage2_hits && stage2_forward && stage2_read
        && stage1_read && written1_word && &cell_count && &cell_clean && &cell_state
        && &cell_freeing);

`ifndef SYNTHESIS
    a_count_invariants :
    assert property (@(posedge clk) disable iff (!rst_n) invariants);
`endif
  end

`ifndef SYNTHESIS

  default clocking @(posedge clk);
  endclocking

  a_init_idle :
  assert property (disable iff (!rst_n) injected_q || init_idle);

  a_dec_counted :
  assert property (disable iff (!rst_n) injected_q || dec_counted);

  a_flush_counted :
  assert property (disable iff (!rst_n) injected_q || flush_counted);

  a_free_once :
  assert property (disable iff (!rst_n) free_expected);

  a_no_underflow :
  assert property (disable iff (!rst_n) injected_q || !underflow);

  // A service decrement to zero frees its cell three cycles later. A flush
  // decrement can wait in the hold for more than one cycle when flushes of
  // two slots follow each other, so its free is covered by the count
  // invariants instead.
  a_dec_frees :
  assert property (disable iff (!rst_n) !injected_q && dec_valid && !dec_same && dec_left == '0
      && !(held && held_ptr == dec_ptr) |-> ##3 free_valid && free_ptr == $past(
      dec_ptr, 3
  ));

  c_merge_frees :
  cover property (disable iff (!rst_n) dec_same && flush_left == '0);

`endif

endmodule

bind mv_refcount mv_refcount_checker #(
    .CodeWidth(CodeWidth)
) u_refcount_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_valid         (init_valid),
    .init_ptr           (init_ptr),
    .init_count         (init_count),
    .dec_valid          (dec_valid),
    .dec_ptr            (dec_ptr),
    .dec_count          (dec_count),
    .flush_valid        (flush_valid),
    .flush_ptr          (flush_ptr),
    .inject_arm         (inject_arm),
    .free_valid         (free_valid),
    .free_ptr           (free_ptr),
    .single_error       (single_error),
    .double_error       (double_error),
    .underflow          (underflow),
    .flush_overflow     (flush_overflow),
    .inject_armed       (inject_armed_q),
    .held               (flush_held_q),
    .held_ptr           (flush_held_ptr_q),
    .stage1_valid       (stage1_q.valid),
    .stage1_dec         (stage1_q.dec),
    .stage1_ptr         (stage1_q.ptr),
    .stage1_amount      (stage1_q.amount),
    .stage2_valid       (stage2_q.valid),
    .stage2_dec         (stage2_q.dec),
    .stage2_ptr         (stage2_q.ptr),
    .stage2_amount      (stage2_q.amount),
    .stage3_valid       (stage3_q.valid),
    .stage3_ptr         (stage3_q.ptr),
    .stage3_count       (stage3_q.count),
    .stage3_free        (stage3_free_q),
    .written1_valid     (written1_q.valid),
    .written1_ptr       (written1_q.ptr),
    .written1_count     (written1_q.count),
    .written2_count     (written2_count_q),
    .stage2_ram_count   (stage2_ram_count_q),
    .stage2_single_error(stage2_single_error_q),
    .stage2_double_error(stage2_double_error_q),
    .stage2_hit3        (stage2_hit3_q),
    .stage2_hit1        (stage2_hit1_q),
    .stage2_hit2        (stage2_hit2_q),
    .read_code          (u_ram.rd_data),
    .slots              (u_ram.mem)
);
