// LEAD NOTE: before writing, read /work/brief/common.md (team rules: never run git commands, build only in build/ingress/, the Style paragraph, the registry rules, how to report). Remove this line when you write the file.
module mv_cell_buffer
  import mv_pkg::*;
(
    input logic clk,
    mv_cbuf_if.buffer cbuf
);

endmodule
