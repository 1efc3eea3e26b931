`timescale 1ns / 1ps

// the netlist carries no package, so the build figures are parameters here
module mv_egress_reset_tb #(
    parameter int DataWidth = 512,
    parameter int CfgWidth = 437
);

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
  logic credit_return;
  logic served;
  logic [2:0] served_class;
  logic discarded;
  logic [2:0] discard_class;
  logic egress_busy;
  logic tx_tvalid;
  logic [DataWidth-1:0] tx_tdata;
  logic [BeatBytes-1:0] tx_tkeep;
  logic tx_tlast;

  int errors = 0;

  assign slot_start = phase == '0;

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
      .in_data      ({DataWidth{1'b0}}),
      .credit_return(credit_return),
      .served       (served),
      .served_class (served_class),
      .discarded    (discarded),
      .discard_class(discard_class),
      .flushing     (1'b0),
      .egress_busy  (egress_busy),
      .tx_tvalid    (tx_tvalid),
      .tx_tready    (1'b1),
      .tx_tdata     (tx_tdata),
      .tx_tkeep     (tx_tkeep),
      .tx_tlast     (tx_tlast)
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
    if ((^{tx_tvalid, tx_tlast, credit_return, served, discarded, egress_busy}) === 1'bx) begin
      errors++;
      if (errors <= 20)
        $display("ERROR %s cycle %0d: tx_tvalid %b tx_tlast %b credit_return %b served %b discarded %b egress_busy %b",
                 when, cycle, tx_tvalid, tx_tlast, credit_return, served, discarded, egress_busy);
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
    if (errors == 0) $display("PASS egress netlist: control outputs known for %0d cycles after reset", WatchCycles);
    else $display("FAIL egress netlist: %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
