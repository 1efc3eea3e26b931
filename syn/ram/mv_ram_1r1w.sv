module mv_ram_1r1w #(
    parameter int Depth = 64,
    parameter int Width = 32
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data
);

  // the flow refuses a flop array above this size
  localparam int FlopBits = 4096;
  localparam int MacroWidth = 64;
  localparam int Columns = (Width + MacroWidth - 1) / MacroWidth;

  if (Depth * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end else if (Depth <= 64) begin : g_regfile_64
    logic [5:0] write_row;
    logic [5:0] read_row;
    logic [Columns*MacroWidth-1:0] write_word;
    // the padding bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Columns*MacroWidth-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign write_row = 6'(wr_addr);
    assign read_row = 6'(rd_addr);
    assign write_word = (Columns * MacroWidth)'(wr_data);
    assign rd_data = read_word[Width-1:0];

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (write_row),
          .wdata_in (write_word[column*MacroWidth+:MacroWidth]),
          .wmask_in ('1),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (read_row),
          .rdata_out(read_word[column*MacroWidth+:MacroWidth])
      );
    end
  end else if (Depth % 128 == 0) begin : g_regfile_128
    // banked by the upper address bits, the read bank is kept for the mux
    localparam int Banks = Depth / 128;
    localparam int BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

    logic [Columns*MacroWidth-1:0] write_word;
    logic [Columns*MacroWidth-1:0] bank_word[Banks];
    logic [BankWidth-1:0] write_bank;
    logic [BankWidth-1:0] read_bank;
    logic [BankWidth-1:0] read_bank_q;

    assign write_word = (Columns * MacroWidth)'(wr_data);
    assign write_bank = BankWidth'(wr_addr >> 7);
    assign read_bank  = BankWidth'(rd_addr >> 7);

    always_ff @(posedge clk) begin
      if (rd_en) read_bank_q <= read_bank;
    end

    assign rd_data = bank_word[read_bank_q][Width-1:0];

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en && write_bank == BankWidth'(bank)),
            .waddr_in (wr_addr[6:0]),
            .wdata_in (write_word[column*MacroWidth+:MacroWidth]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (rd_en && read_bank == BankWidth'(bank)),
            .raddr_in (rd_addr[6:0]),
            .rdata_out(bank_word[bank][column*MacroWidth+:MacroWidth])
        );
      end
    end
  end else begin : g_no_macro
    $error("mv_ram_1r1w: no macro for %0d x %0d", Depth, Width);
  end

endmodule
