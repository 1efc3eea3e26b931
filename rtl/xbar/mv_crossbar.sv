// LEAD NOTE: before writing, read /work/brief/common.md (team rules: never run git commands, build only in build/ingress/, the Style paragraph, the registry rules, how to report). Remove this line when you write the file.
module mv_crossbar
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_sched_if.xbar sched,
    mv_xbar_if.xbar xbar,
    mv_cell_stream_if.xbar cells
);

endmodule
