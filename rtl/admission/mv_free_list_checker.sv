module mv_free_list_checker
  import mv_pkg::*;
#(
    parameter int CodeWidth = 8
) (
    input logic clk,
    input logic rst_n,
    input logic available,
    input logic pop,
    input ptr_t pop_ptr,
    input logic pop_double_error,
    input logic push,
    input ptr_t push_ptr,
    input logic inject_arm,
    /* verilator lint_off UNUSEDSIGNAL */
    // queue state, read only in builds of at most 64 cells
    input logic inject_armed,
    input len_t fresh,
    input ptr_t head,
    input ptr_t tail,
    input len_t level,
    input logic answer_valid,
    input logic answer_fresh,
    input ptr_t answer_fresh_ptr,
    input logic [CodeWidth-1:0] read_code,
    input logic [CodeWidth-1:0] slots[CellsPerInput]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // free set, every pointer free after reset
  logic [CellsPerInput-1:0] free_q;
  logic injected_q;
  logic answer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
      injected_q <= 1'b0;
      answer_q <= 1'b0;
    end else begin
      answer_q <= pop;
      if (answer_q && !pop_double_error) free_q[pop_ptr] <= 1'b0;
      if (push) free_q[push_ptr] <= 1'b1;
      if (inject_arm) injected_q <= 1'b1;
    end
  end

  logic pop_was_free;
  logic push_was_held;
  logic available_exact;
  int   free_count;

  always_comb begin
    free_count = 0;
    for (int p = 0; p < CellsPerInput; p++) free_count += int'(free_q[p]);
  end

  assign pop_was_free = !answer_q || injected_q || free_q[pop_ptr];
  assign push_was_held = !push || injected_q || !free_q[push_ptr];
  assign available_exact = injected_q || available == (free_count - int'(answer_q) != 0);

  // immediate forms, also taken by the formal flow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_pop_was_free : assert (pop_was_free);
      a_push_was_held : assert (push_was_held);
      a_available_exact : assert (available_exact);
    end
  end

  // Queue invariants for builds of up to 64 cells. They make the three checks
  // above inductive, and the formal harness asserts each of them.
  if (CellsPerInput <= 64) begin : g_queue
    localparam int Cells = CellsPerInput;

    // queue entries by RAM address, an address holds one while it lies in head..tail
    ptr_t entry_ptr[Cells];
    logic entry_single[Cells];
    logic entry_double[Cells];
    logic entry_valid[Cells];
    ptr_t read_ptr;
    logic read_single;
    logic read_double;

    for (genvar address = 0; address < Cells; address++) begin : g_entry
      mv_secded_dec #(
          .DataWidth(PtrWidth)
      ) u_decoder (
          .code        (slots[address]),
          .data        (entry_ptr[address]),
          .single_error(entry_single[address]),
          .double_error(entry_double[address])
      );
      ptr_t offset;

      assign offset = ptr_t'(address) - head;
      assign entry_valid[address] = len_t'(offset) < level;
    end

    mv_secded_dec #(
        .DataWidth(PtrWidth)
    ) u_read_decoder (
        .code        (read_code),
        .data        (read_ptr),
        .single_error(read_single),
        .double_error(read_double)
    );

    // pointers at and above the fresh boundary have never been handed out
    logic answer_recycled;
    int   fresh_base;

    assign answer_recycled = answer_valid && !answer_fresh;
    assign fresh_base = int'(fresh) - int'(answer_valid && answer_fresh);

    logic ranges;
    logic pointers;
    logic answer_state;
    logic answer_pointer;
    logic fresh_free;
    logic [Cells-1:0] entry_clean;
    logic [Cells-1:0] entry_free;
    logic [Cells-1:0] entry_unique;
    logic free_total;

    assign ranges = int'(fresh) <= Cells && int'(level) <= Cells;
    assign pointers = tail == head + ptr_t'(level) && answer_valid == answer_q && !inject_armed;
    assign answer_state = !answer_valid || (answer_fresh ? fresh != '0 : int'(fresh) == Cells);
    assign answer_pointer = !answer_valid || (answer_fresh
        ? answer_fresh_ptr == ptr_t'(fresh - len_t'(1))
        : !read_single && !read_double && free_q[read_ptr]);
    assign free_total = free_count == Cells - fresh_base + int'(level) + int'(answer_recycled);

    always_comb begin
      fresh_free = 1'b1;
      for (int p = 0; p < Cells; p++) if (p >= fresh_base && !free_q[p]) fresh_free = 1'b0;
      for (int i = 0; i < Cells; i++) begin
        entry_clean[i] = !entry_valid[i] || (!entry_single[i] && !entry_double[i]);
        entry_free[i] = !entry_valid[i] || (int'(entry_ptr[i]) < fresh_base
            && free_q[entry_ptr[i]] && !(answer_recycled && entry_ptr[i] == read_ptr));
        entry_unique[i] = 1'b1;
        for (int j = 0; j < i; j++) begin
          if (entry_valid[i] && entry_valid[j] && entry_ptr[j] == entry_ptr[i]) begin
            entry_unique[i] = 1'b0;
          end
        end
      end
    end

    logic invariants;

    assign invariants = injected_q || (ranges && pointers && answer_state && answer_pointer
        && fresh_free && free_total && &entry_clean && &entry_free && &entry_unique);

`ifndef SYNTHESIS
    a_queue_invariants :
    assert property (@(posedge clk) disable iff (!rst_n) invariants);
`endif
  end

`ifndef SYNTHESIS

  default clocking @(posedge clk);
  endclocking

  a_pop_free :
  assert property (disable iff (!rst_n) pop_was_free);

  a_push_held :
  assert property (disable iff (!rst_n) push_was_held);

  a_available :
  assert property (disable iff (!rst_n) available_exact);

`endif

endmodule

bind mv_free_list mv_free_list_checker #(
    .CodeWidth(CodeWidth)
) u_free_list_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .available       (available),
    .pop             (pop),
    .pop_ptr         (pop_ptr),
    .pop_double_error(pop_double_error),
    .push            (push),
    .push_ptr        (push_ptr),
    .inject_arm      (inject_arm),
    .inject_armed    (inject_armed_q),
    .fresh           (fresh_q),
    .head            (head_q),
    .tail            (tail_q),
    .level           (level_q),
    .answer_valid    (answer_valid_q),
    .answer_fresh    (answer_fresh_q),
    .answer_fresh_ptr(answer_fresh_ptr_q),
    .read_code       (u_ram.rd_data),
    .slots           (u_ram.mem)
);
