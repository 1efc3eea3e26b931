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

  // one identical slice per output, so that synthesis maps one and reuses it
  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    port_mask_t mark_column;

    for (genvar source = 0; source < NumPorts; source++) begin : g_source
      assign mark_column[source] = xbar.in_mark[source][out];
    end

    mv_xbar_slice u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .phase    (slot.phase),
        .src_valid(sched.src_valid[out]),
        .src      (sched.src[out]),
        .in_valid (xbar.in_valid),
        .in_data  (xbar.in_data),
        .in_mark  (mark_column),
        .out_valid(cells.valid[out]),
        .out_first(cells.first[out]),
        .out_last (cells.last[out]),
        .out_mark (cells.mark[out]),
        .out_data (cells.data[out])
    );
  end

endmodule
