`timescale 1ns / 1ps

// the netlist carries no package, so the layout build's figures are parameters here
module mv_cellread_reset_tb #(
    parameter int SlotCycles = 8,
    parameter int DataWidth  = 256,
    parameter int PtrWidth   = 6,
    parameter int NumPorts   = 4
);

  localparam int PhaseWidth = $clog2(SlotCycles);

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [PhaseWidth-1:0] phase;
  logic [15:0] slot_count;
  logic xbar_valid;
  logic [DataWidth-1:0] xbar_data;
  logic [NumPorts-1:0] xbar_mark;

  mv_gate_reset_check #(
      .SlotCycles  (SlotCycles),
      .ControlWidth(1 + NumPorts),
      .Unit        ("cell read"),
      .Outputs     ("xbar_valid xbar_mark")
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .phase     (phase),
      .slot_count(slot_count),
      .control   ({xbar_valid, xbar_mark})
  );

  mv_cellread_pnr_top u_netlist (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_start  (slot_start),
      .phase       (phase),
      .slot_count  (slot_count),
      .cbuf_wr_en  (1'b0),
      .cbuf_wr_beat(3'd0),
      .cbuf_wr_ptr ({PtrWidth{1'b0}}),
      .cbuf_wr_data({DataWidth{1'b0}}),
      .read_valid  (1'b0),
      .read_ptr    ({PtrWidth{1'b0}}),
      .read_mark   ({NumPorts{1'b0}}),
      .xbar_valid  (xbar_valid),
      .xbar_data   (xbar_data),
      .xbar_mark   (xbar_mark)
  );

endmodule
