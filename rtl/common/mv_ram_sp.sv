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

  // behavioural model, mapped to a macro in synthesis
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

endmodule
