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
  localparam int ResetCycles = 8;
  localparam int WatchCycles = 64 * SlotCycles;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slot_start;
  logic [PhaseWidth-1:0] phase = '0;
  logic [15:0] slot_count = '0;
  logic [NumPorts-1:0] match_valid;
  logic [NumPorts*PortWidth-1:0] match_out;
  logic [NumPorts-1:0] commit_valid;
  logic [NumPorts*NumPorts-1:0] commit_bitmap;
  logic [NumPorts-1:0] src_valid;
  logic [NumPorts*PortWidth-1:0] src;

  int errors = 0;

  assign slot_start = phase == '0;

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
    if ((^{match_valid, commit_valid, src_valid}) === 1'bx) begin
      errors++;
      if (errors <= 20)
        $display("ERROR %s cycle %0d: match_valid %b commit_valid %b src_valid %b", when, cycle,
                 match_valid, commit_valid, src_valid);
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
    if (errors == 0) $display("PASS scheduler netlist: control outputs known for %0d cycles after reset", WatchCycles);
    else $display("FAIL scheduler netlist: %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
