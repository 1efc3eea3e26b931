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
  localparam int ResetCycles = 8;
  localparam int WatchCycles = 64 * SlotCycles;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slot_start;
  logic [PhaseWidth-1:0] phase = '0;
  logic [15:0] slot_count = '0;
  logic [NumPorts-1:0] out_valid;
  logic [NumPorts-1:0] out_first;
  logic [NumPorts-1:0] out_last;
  logic [NumPorts*DataWidth-1:0] out_data;

  int errors = 0;

  assign slot_start = phase == '0;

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
      .out_valid (out_valid),
      .out_first (out_first),
      .out_last  (out_last),
      .out_data  (out_data)
  );

  always #1 clk = ~clk;

  // slot timer as the switch runs it, from the first cycle after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      slot_count <= '0;
    end else begin
      phase <= phase + 1'b1;
      if (phase == PhaseWidth'(SlotCycles - 1)) slot_count <= slot_count + 1'b1;
    end
  end

  task automatic check_known(input string when, input int cycle);
    if ((^{out_valid, out_first, out_last}) === 1'bx) begin
      errors++;
      if (errors <= 20)
        $display("ERROR %s cycle %0d: out_valid %b out_first %b out_last %b", when, cycle, out_valid,
                 out_first, out_last);
    end
  endtask

  // sampled just before each rising edge, from the first edge in reset on
  initial begin
    @(posedge clk);
    for (int cycle = 1; cycle < ResetCycles; cycle++) begin
      #1.5;
      check_known("in reset", cycle);
      @(posedge clk);
    end
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < WatchCycles; cycle++) begin
      @(posedge clk);
      #1.5;
      check_known("after reset", cycle);
    end
    if (errors == 0) $display("PASS crossbar netlist: control outputs known for %0d cycles after reset", WatchCycles);
    else $display("FAIL crossbar netlist: %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
