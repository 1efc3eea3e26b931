// LEAD NOTE: before writing, read /work/brief/common.md (team rules: never run git commands, build only in build/ingress/, the Style paragraph, the registry rules, how to report). Remove this line when you write the file.
module mv_cell_read
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_read_if.reader read,
    mv_cbuf_if.reader cbuf,
    mv_xbar_if.reader xbar
);

endmodule
