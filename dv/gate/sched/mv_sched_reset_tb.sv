`timescale 1ns / 1ps

// the netlist carries no package, so the build figures are parameters here
module mv_sched_reset_tb #(
    parameter int NumPorts = 8,
    parameter int SlotCycles = 8,
    parameter int LenWidth = 11,
    parameter int KeyWidth = 19
);

  localparam int PortWidth = $clog2(NumPorts);
  localparam int PhaseWidth = $clog2(SlotCycles);

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [PhaseWidth-1:0] phase;
  logic [15:0] slot_count;
  logic [NumPorts-1:0] match_valid;
  logic [NumPorts*PortWidth-1:0] match_out;
  logic [NumPorts-1:0] commit_valid;
  logic [NumPorts*NumPorts-1:0] commit_bitmap;
  logic [NumPorts-1:0] src_valid;
  logic [NumPorts*PortWidth-1:0] src;

  mv_gate_reset_check #(
      .SlotCycles  (SlotCycles),
      .ControlWidth(3 * NumPorts),
      .Unit        ("scheduler"),
      .Outputs     ("match_valid commit_valid src_valid")
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .phase     (phase),
      .slot_count(slot_count),
      .control   ({match_valid, commit_valid, src_valid})
  );

  mv_sched_synth_top u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_start   (slot_start),
      .phase        (phase),
      .slot_count   (slot_count),
      .out_enable   ({NumPorts{1'b1}}),
      .voq_len      ({NumPorts * NumPorts * LenWidth{1'b0}}),
      .voq_key      ({NumPorts * NumPorts * KeyWidth{1'b0}}),
      .fenced       ({NumPorts{1'b0}}),
      .ext_cand     ({NumPorts * NumPorts{1'b0}}),
      .credit_return({NumPorts{1'b0}}),
      .match_valid  (match_valid),
      .match_out    (match_out),
      .commit_valid (commit_valid),
      .commit_bitmap(commit_bitmap),
      .src_valid    (src_valid),
      .src          (src)
  );

endmodule
