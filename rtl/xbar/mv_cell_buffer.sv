module mv_cell_buffer
  import mv_pkg::*;
(
    input logic clk,
    mv_cbuf_if.buffer cbuf
);

endmodule
