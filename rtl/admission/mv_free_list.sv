module mv_free_list
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic available,
    input  logic pop,

    // pop answer, one cycle after pop
    output ptr_t pop_ptr,
    output logic pop_single_error,
    output logic pop_double_error,
    output ptr_t pop_addr,

    input logic push,
    input ptr_t push_ptr,

    input logic inject_arm,
    input logic inject_double,

    output len_t fresh_used,
    output len_t level
);

  localparam int CodeWidth = mv_secded_pkg::code_width(PtrWidth);

  typedef logic [CodeWidth-1:0] code_t;

  len_t  fresh_q;
  ptr_t  head_q;
  ptr_t  tail_q;
  len_t  level_q;
  logic  inject_armed_q;
  logic  inject_double_q;

  logic  fresh_left;
  logic  recycled_pop;
  code_t push_code;
  code_t write_code;
  code_t read_code;
  ptr_t  read_ptr;
  logic  read_single_error;
  logic  read_double_error;

  logic  answer_valid_q;
  logic  answer_fresh_q;
  ptr_t  answer_fresh_ptr_q;
  ptr_t  answer_addr_q;

  // fresh pointers first, recycled ones once every pointer has been used
  assign fresh_left = (fresh_q < len_t'(CellsPerInput));
  assign recycled_pop = pop && !fresh_left;
  assign available = fresh_left || (level_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
    end else begin
      if (pop && fresh_left) fresh_q <= fresh_q + len_t'(1);
      if (recycled_pop) head_q <= head_q + ptr_t'(1);
      if (push) tail_q <= tail_q + ptr_t'(1);
      level_q <= level_q + len_t'(push) - len_t'(recycled_pop);
    end
  end

  // write-side bit flip, armed by an injection request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_arm) begin
      inject_armed_q  <= 1'b1;
      inject_double_q <= inject_double;
    end else if (push) begin
      inject_armed_q <= 1'b0;
    end
  end

  mv_secded_enc #(
      .DataWidth(PtrWidth)
  ) u_encoder (
      .data(push_ptr),
      .code(push_code)
  );

  always_comb begin
    write_code = push_code;
    if (inject_armed_q) begin
      write_code[0] = ~push_code[0];
      if (inject_double_q) write_code[1] = ~push_code[1];
    end
  end

  mv_ram_1r1w #(
      .Depth(CellsPerInput),
      .Width(CodeWidth)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(tail_q),
      .wr_data(write_code),
      .rd_en  (recycled_pop),
      .rd_addr(head_q),
      .rd_data(read_code)
  );

  mv_secded_dec #(
      .DataWidth(PtrWidth)
  ) u_decoder (
      .code        (read_code),
      .data        (read_ptr),
      .single_error(read_single_error),
      .double_error(read_double_error)
  );

  // answer stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
      answer_fresh_q <= 1'b0;
    end else begin
      answer_valid_q <= pop;
      answer_fresh_q <= fresh_left;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      answer_fresh_ptr_q <= fresh_q[PtrWidth-1:0];
      answer_addr_q <= head_q;
    end
  end

  assign pop_ptr = answer_fresh_q ? answer_fresh_ptr_q : read_ptr;
  assign pop_single_error = answer_valid_q && !answer_fresh_q && read_single_error;
  assign pop_double_error = answer_valid_q && !answer_fresh_q && read_double_error;
  assign pop_addr = answer_addr_q;

  assign fresh_used = fresh_q;
  assign level = level_q;

endmodule
