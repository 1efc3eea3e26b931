module mv_fifo_checker (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic full,
    input logic empty
);

`ifndef SYNTHESIS
  // overflow and underflow
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
  else $error("fifo push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("fifo pop while empty");
`endif

endmodule

bind mv_fifo mv_fifo_checker u_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty)
);
