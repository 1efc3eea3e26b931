`timescale 1ns / 1ps

// the netlist carries no package, so the layout build's figures are parameters here
module mv_weight_reset_tb #(
    parameter int SlotCycles = 8,
    parameter int NumPorts   = 4,
    parameter int NumClasses = 8,
    parameter int LenWidth   = 7,
    parameter int KeyWidth   = 19,
    parameter int CfgWidth   = 324
);

  localparam int PhaseWidth = $clog2(SlotCycles);
  localparam int Queues = NumPorts * NumClasses;

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [PhaseWidth-1:0] phase;
  logic [15:0] slot_count;
  logic [Queues*KeyWidth-1:0] class_key;
  logic [NumPorts*KeyWidth-1:0] voq_key;

  // the keys steer the scheduler's match and the queue manager's class choice
  mv_gate_reset_check #(
      .SlotCycles  (SlotCycles),
      .ControlWidth((Queues + NumPorts) * KeyWidth),
      .Unit        ("weight generator"),
      .Outputs     ("class_key voq_key")
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .phase     (phase),
      .slot_count(slot_count),
      .control   ({class_key, voq_key})
  );

  mv_weight_pnr_top u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot_start),
      .phase          (phase),
      .slot_count     (slot_count),
      .cfg_active     ({CfgWidth{1'b0}}),
      .out_active     ({NumPorts{1'b1}}),
      .arrival_valid  (1'b0),
      .arrival_dropped(1'b0),
      .arrival_class  (3'd0),
      .arrival_bitmap ({NumPorts{1'b0}}),
      .class_len      ({Queues * LenWidth{1'b0}}),
      .head_change    ({Queues{1'b0}}),
      .class_key      (class_key),
      .voq_key        (voq_key)
  );

endmodule
