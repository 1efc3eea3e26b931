// LEAD NOTE: before writing, read /work/brief/common.md (team rules: never run git commands, build only in build/ingress/, the Style paragraph, the registry rules, how to report). Remove this line when you write the file.
module mv_ingress
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    input logic sweep_done,
    input logic rx_tvalid,
    output logic rx_tready,
    input data_t rx_tdata,
    input keep_t rx_tkeep,
    input logic rx_tlast,
    input logic rx_tuser,
    mv_alloc_if.ingress alloc,
    mv_group_lookup_if.ingress lookup,
    mv_enq_req_if.ingress enq,
    mv_cbuf_if.ingress cbuf,
    mv_stats_if.ingress stats
);

endmodule
