`timescale 1ns / 1ps

module mv_gate_reset_check #(
    parameter int SlotCycles = 8,
    parameter int ControlWidth = 1,
    parameter string Unit = "unit",
    parameter string Outputs = "control"
) (
    output logic                          clk,
    output logic                          rst_n,
    output logic                          slot_start,
    output logic [$clog2(SlotCycles)-1:0] phase,
    output logic [                  15:0] slot_count,
    input  logic [      ControlWidth-1:0] control
);

  localparam int PhaseWidth = $clog2(SlotCycles);
  localparam int ResetCycles = 8;
  localparam int WatchCycles = 64 * SlotCycles;

  int errors = 0;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    phase = '0;
    slot_count = '0;
  end

  assign slot_start = phase == '0;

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
    if ((^control) === 1'bx) begin
      errors++;
      if (errors <= 20) $display("ERROR %s cycle %0d: %s %b", when, cycle, Outputs, control);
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
    if (errors == 0)
      $display(
          "PASS %s netlist: control outputs known for %0d cycles after reset", Unit, WatchCycles
      );
    else $display("FAIL %s netlist: %0d cycles with an unknown control output", Unit, errors);
    $finish;
  end

endmodule
