module mv_free_list_formal
  import mv_pkg::*;
(
    input logic clk,
    input logic pop_any,
    input logic push_any,
    input ptr_t push_ptr_any
);

  logic rst_n = 1'b0;

  // reset in the first cycle only
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic available;
  logic pop;
  ptr_t pop_ptr;
  logic pop_single_error;
  logic pop_double_error;
  ptr_t pop_addr;
  logic push;
  len_t fresh_used;
  len_t level;

  // pointers free in the harness view, and pointers handed out
  logic [CellsPerInput-1:0] free_q;
  logic [CellsPerInput-1:0] owned_q;
  logic pop_q;
  len_t free_count;

  assign pop  = rst_n && pop_any && available;
  assign push = rst_n && push_any && owned_q[push_ptr_any];

  mv_free_list dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .available       (available),
      .pop             (pop),
      .pop_ptr         (pop_ptr),
      .pop_single_error(pop_single_error),
      .pop_double_error(pop_double_error),
      .pop_addr        (pop_addr),
      .push            (push),
      .push_ptr        (push_ptr_any),
      .inject_arm      (1'b0),
      .inject_double   (1'b0),
      .fresh_used      (fresh_used),
      .level           (level)
  );

  always_comb begin
    free_count = '0;
    for (int p = 0; p < CellsPerInput; p++) free_count = free_count + len_t'(free_q[p]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q  <= '1;
      owned_q <= '0;
      pop_q   <= 1'b0;
    end else begin
      pop_q <= pop;
      if (pop_q) begin
        free_q[pop_ptr]  <= 1'b0;
        owned_q[pop_ptr] <= 1'b1;
      end
      if (push) begin
        free_q[push_ptr_any]  <= 1'b1;
        owned_q[push_ptr_any] <= 1'b0;
      end
    end
  end

  // a pointer is handed out only while free, and every free pointer can be popped
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_pop_free : assert (!pop_q || free_q[pop_ptr]);
      a_pop_not_pushed : assert (!pop_q || !(push && push_ptr_any == pop_ptr));
      a_available : assert (available == (32'(free_count) - 32'(pop_q) != 0));
      a_no_error : assert (!pop_single_error && !pop_double_error);
    end
  end

  // strengthening invariants of the unit checker
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_owned :
      assert (owned_q == ~free_q && free_q == dut.u_free_list_checker.free_q
          && pop_q == dut.u_free_list_checker.answer_q);
      a_ranges : assert (dut.u_free_list_checker.g_queue.ranges);
      a_pointers : assert (dut.u_free_list_checker.g_queue.pointers);
      a_answer_state : assert (dut.u_free_list_checker.g_queue.answer_state);
      a_answer_pointer : assert (dut.u_free_list_checker.g_queue.answer_pointer);
      a_fresh_free : assert (dut.u_free_list_checker.g_queue.fresh_free);
      a_free_total : assert (dut.u_free_list_checker.g_queue.free_total);
      a_entry_clean : assert (&dut.u_free_list_checker.g_queue.entry_clean);
      a_entry_free : assert (&dut.u_free_list_checker.g_queue.entry_free);
      a_entry_unique : assert (&dut.u_free_list_checker.g_queue.entry_unique);
      a_not_injected : assert (!dut.u_free_list_checker.injected_q);
    end
  end

  // reachability of the recycled path
  len_t popped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) popped_q <= '0;
    else if (pop_q && popped_q != len_t'(2 * CellsPerInput - 1)) popped_q <= popped_q + len_t'(1);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (pop_q && popped_q == len_t'(CellsPerInput));
      cover (pop_q && popped_q == len_t'(CellsPerInput + 3) && free_count == len_t'(1));
    end
  end

endmodule
