`timescale 1ns / 1ps

// the netlist carries no package, so the build figures are parameters here
module mv_xbar_reset_tb #(
    parameter int NumPorts = 8,
    parameter int DataWidth = 256
);

  localparam int PortWidth = $clog2(NumPorts);
  localparam int BeatBytes = DataWidth / 8;
  localparam int SlotCycles = 256 / BeatBytes;
  localparam int PhaseWidth = $clog2(SlotCycles);

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [PhaseWidth-1:0] phase;
  logic [15:0] slot_count;
  logic [NumPorts-1:0] out_valid;
  logic [NumPorts-1:0] out_first;
  logic [NumPorts-1:0] out_last;
  logic [NumPorts-1:0] out_mark;
  logic [NumPorts*DataWidth-1:0] out_data;

  mv_gate_reset_check #(
      .SlotCycles  (SlotCycles),
      .ControlWidth(4 * NumPorts),
      .Unit        ("crossbar"),
      .Outputs     ("out_valid out_first out_last out_mark")
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .phase     (phase),
      .slot_count(slot_count),
      .control   ({out_valid, out_first, out_last, out_mark})
  );

  mv_xbar_synth_top u_netlist (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .phase     (phase),
      .slot_count(slot_count),
      .src_valid ({NumPorts{1'b0}}),
      .src       ({NumPorts * PortWidth{1'b0}}),
      .in_valid  ({NumPorts{1'b0}}),
      .in_data   ({NumPorts * DataWidth{1'b0}}),
      .in_mark   ({NumPorts * NumPorts{1'b0}}),
      .out_valid (out_valid),
      .out_first (out_first),
      .out_last  (out_last),
      .out_mark  (out_mark),
      .out_data  (out_data)
  );

endmodule
