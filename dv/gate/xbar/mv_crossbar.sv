// stands in for the rtl crossbar so that the switch runs on its synthesized netlist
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

  logic [NumPorts*PortWidth-1:0] src;
  logic [NumPorts*DataWidth-1:0] in_data;
  logic [NumPorts*DataWidth-1:0] out_data;
  logic [ NumPorts*NumPorts-1:0] in_mark;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assign src[port*PortWidth+:PortWidth] = sched.src[port];
    assign in_data[port*DataWidth+:DataWidth] = xbar.in_data[port];
    assign in_mark[port*NumPorts+:NumPorts] = xbar.in_mark[port];
    assign cells.data[port] = out_data[port*DataWidth+:DataWidth];
  end

  mv_xbar_synth_top u_netlist (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot.slot_start),
      .phase     (slot.phase),
      .slot_count(slot.slot_count),
      .src_valid (sched.src_valid),
      .src       (src),
      .in_valid  (xbar.in_valid),
      .in_data   (in_data),
      .in_mark   (in_mark),
      .out_valid (cells.valid),
      .out_first (cells.first),
      .out_last  (cells.last),
      .out_mark  (cells.mark),
      .out_data  (out_data)
  );

endmodule
