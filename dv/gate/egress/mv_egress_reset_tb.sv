`timescale 1ns / 1ps

// the netlist carries no package, so the build figures are parameters here
module mv_egress_reset_tb #(
    parameter int DataWidth = 256,
    parameter int CfgWidth = 563
);

  localparam int BeatBytes = DataWidth / 8;
  localparam int SlotCycles = 256 / BeatBytes;
  localparam int PhaseWidth = $clog2(SlotCycles);

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [PhaseWidth-1:0] phase;
  logic [15:0] slot_count;
  logic credit_return;
  logic served;
  logic [2:0] served_class;
  logic discarded;
  logic [2:0] discard_class;
  logic marked;
  logic [2:0] mark_class;
  logic egress_busy;
  logic tx_tvalid;
  logic [DataWidth-1:0] tx_tdata;
  logic [BeatBytes-1:0] tx_tkeep;
  logic tx_tlast;

  mv_gate_reset_check #(
      .SlotCycles  (SlotCycles),
      .ControlWidth(7),
      .Unit        ("egress"),
      .Outputs     ("tx_tvalid tx_tlast credit_return served discarded marked egress_busy")
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .phase     (phase),
      .slot_count(slot_count),
      .control   ({tx_tvalid, tx_tlast, credit_return, served, discarded, marked, egress_busy})
  );

  mv_egress_synth_top u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_start   (slot_start),
      .phase        (phase),
      .slot_count   (slot_count),
      .cfg_active   ({CfgWidth{1'b0}}),
      .in_valid     (1'b0),
      .in_first     (1'b0),
      .in_last      (1'b0),
      .in_mark      (1'b0),
      .in_data      ({DataWidth{1'b0}}),
      .credit_return(credit_return),
      .served       (served),
      .served_class (served_class),
      .discarded    (discarded),
      .discard_class(discard_class),
      .marked       (marked),
      .mark_class   (mark_class),
      .flushing     (1'b0),
      .egress_busy  (egress_busy),
      .tx_tvalid    (tx_tvalid),
      .tx_tready    (1'b1),
      .tx_tdata     (tx_tdata),
      .tx_tkeep     (tx_tkeep),
      .tx_tlast     (tx_tlast)
  );

endmodule
