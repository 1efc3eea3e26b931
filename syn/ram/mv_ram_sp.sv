module mv_ram_sp #(
    parameter int Depth = 64,
    parameter int Width = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  // the flow refuses a flop array above this size
  localparam int FlopBits = 4096;
  // the layout build keeps 64 cells per input, and its flow sets
  // MV_RAM_SP_64X256 to put them on the 64-word macro
`ifdef MV_RAM_SP_64X256
  `define MV_RAM_SP_MACRO fakeram7_64x256
  localparam int MacroDepth = 64;
  localparam int MacroWidth = 256;
`else
  `define MV_RAM_SP_MACRO fakeram7_2048x39
  localparam int MacroDepth = 2048;
  localparam int MacroWidth = 39;
`endif
  localparam int Columns = (Width + MacroWidth - 1) / MacroWidth;

  if (Depth * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end else if (Depth == MacroDepth) begin : g_fakeram
    logic [Columns*MacroWidth-1:0] write_word;
    // the padding bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Columns*MacroWidth-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign write_word = (Columns * MacroWidth)'(wdata);
    assign rdata = read_word[Width-1:0];

    for (genvar column = 0; column < Columns; column++) begin : g_column
      `MV_RAM_SP_MACRO u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (write_word[column*MacroWidth+:MacroWidth]),
          .rd_out (read_word[column*MacroWidth+:MacroWidth])
      );
    end
  end else begin : g_no_macro
    $error("mv_ram_sp: no macro for %0d x %0d", Depth, Width);
  end

endmodule

`undef MV_RAM_SP_MACRO
