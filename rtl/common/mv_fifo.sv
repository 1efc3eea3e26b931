module mv_fifo #(
    parameter int Depth = 4,
    parameter int Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [Width-1:0] push_data,
    output logic             full,
    input  logic             pop,
    output logic [Width-1:0] pop_data,
    output logic             empty,
    output logic [$clog2(Depth+1)-1:0] level
);

  localparam int IndexWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] slots[Depth];
  logic [IndexWidth-1:0] head_q;
  logic [IndexWidth-1:0] tail_q;
  logic [$clog2(Depth+1)-1:0] level_q;

  function automatic logic [IndexWidth-1:0] advance(input logic [IndexWidth-1:0] index);
    return (index == IndexWidth'(Depth - 1)) ? '0 : index + IndexWidth'(1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      level_q <= '0;
    end else begin
      if (push) tail_q <= advance(tail_q);
      if (pop) head_q <= advance(head_q);
      level_q <= level_q + ($clog2(Depth + 1))'(push) - ($clog2(Depth + 1))'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) slots[tail_q] <= push_data;
  end

  assign pop_data = slots[head_q];
  assign empty = (level_q == '0);
  assign full = (level_q == ($clog2(Depth + 1))'(Depth));
  assign level = level_q;

endmodule
