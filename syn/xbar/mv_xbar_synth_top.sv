module mv_xbar_synth_top
  import mv_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 slot_start,
    input  phase_t                               phase,
    input  slot_count_t                          slot_count,
    input  port_mask_t                           src_valid,
    input  logic        [NumPorts*PortWidth-1:0] src,
    input  port_mask_t                           in_valid,
    input  logic        [NumPorts*DataWidth-1:0] in_data,
    input  logic        [ NumPorts*NumPorts-1:0] in_mark,
    output port_mask_t                           out_valid,
    output port_mask_t                           out_first,
    output port_mask_t                           out_last,
    output port_mask_t                           out_mark,
    output logic        [NumPorts*DataWidth-1:0] out_data
);

  mv_slot_if slot ();
  mv_sched_if sched ();
  mv_xbar_if xbar ();
  mv_cell_stream_if cells ();

  // flat ports to interfaces
  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign sched.src_valid = src_valid;
  assign xbar.in_valid = in_valid;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assign sched.src[port] = src[port*PortWidth+:PortWidth];
    assign xbar.in_data[port] = in_data[port*DataWidth+:DataWidth];
    assign xbar.in_mark[port] = in_mark[port*NumPorts+:NumPorts];
    assign out_data[port*DataWidth+:DataWidth] = cells.data[port];
  end

  assign out_valid = cells.valid;
  assign out_first = cells.first;
  assign out_last  = cells.last;
  assign out_mark  = cells.mark;

  mv_crossbar u_crossbar (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.unit),
      .sched(sched.xbar),
      .xbar (xbar.xbar),
      .cells(cells.xbar)
  );

endmodule
