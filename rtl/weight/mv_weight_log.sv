module mv_weight_log
  import mv_pkg::*;
#(
    parameter int Width = 17,
    parameter int TableFrac = 14
) (
    input logic clk,
    input logic [Width-1:0] value,
    output logic [LogIntWidth+TableFrac-1:0] coarse,
    output logic [TableFrac-1:0] step
);

  localparam int PadWidth = 1 << LogIntWidth;
  localparam int TableIndexWidth = 5;
  localparam int TableEntries = 1 << TableIndexWidth;
  localparam int RemainderWidth = LogFracWidth - TableIndexWidth;
  localparam int StepWidth = TableFrac - 4;
  localparam int ProductWidth = StepWidth + RemainderWidth;

  // leading one, by halving the zero field at each level
  logic [PadWidth-1:0] level[LogIntWidth+1];
  logic [LogIntWidth-1:0] zeros;

  assign level[0] = PadWidth'(value);

  for (genvar depth = 0; depth < LogIntWidth; depth++) begin : g_level
    localparam int Span = PadWidth >> (depth + 1);

    assign zeros[LogIntWidth-1-depth] = (level[depth][PadWidth-1-:Span] == '0);
    assign level[depth+1] = zeros[LogIntWidth-1-depth] ? level[depth] << Span : level[depth];
  end

  // bits below the leading one
  logic [LogIntWidth-1:0] msb_q;
  logic [TableIndexWidth-1:0] index_q;
  logic [RemainderWidth-1:0] remainder_q;

  always_ff @(posedge clk) begin
    msb_q <= ~zeros;
    index_q <= level[LogIntWidth][PadWidth-2-:TableIndexWidth];
    remainder_q <= level[LogIntWidth][PadWidth-2-TableIndexWidth-:RemainderWidth];
  end

  // table and linear interpolation
  localparam logic [TableEntries-1:0][StepWidth-1:0] StepTable = step_values();

  logic [ProductWidth-1:0] product;

  assign product = ProductWidth'(StepTable[index_q]) * ProductWidth'(remainder_q);

  always_ff @(posedge clk) begin
    coarse <= {msb_q, TableFrac'(log_table({1'b0, index_q}))};
    step   <= TableFrac'(product >> RemainderWidth);
  end

  function automatic logic [TableEntries-1:0][StepWidth-1:0] step_values();
    for (int index = 0; index < TableEntries; index++) begin
      step_values[index] = StepWidth'(log_table(6'(index + 1)) - log_table(6'(index)));
    end
  endfunction

  // log2(1 + index/32), 14 fraction bits
  function automatic logic [14:0] log_table(input logic [5:0] index);
    case (index)
      6'd0: return 15'h0;
      6'd1: return 15'h2d7;
      6'd2: return 15'h599;
      6'd3: return 15'h846;
      6'd4: return 15'hae0;
      6'd5: return 15'hd68;
      6'd6: return 15'hfde;
      6'd7: return 15'h1244;
      6'd8: return 15'h149a;
      6'd9: return 15'h16e2;
      6'd10: return 15'h191c;
      6'd11: return 15'h1b48;
      6'd12: return 15'h1d67;
      6'd13: return 15'h1f7b;
      6'd14: return 15'h2182;
      6'd15: return 15'h237e;
      6'd16: return 15'h2570;
      6'd17: return 15'h2757;
      6'd18: return 15'h2935;
      6'd19: return 15'h2b09;
      6'd20: return 15'h2cd4;
      6'd21: return 15'h2e96;
      6'd22: return 15'h3050;
      6'd23: return 15'h3202;
      6'd24: return 15'h33ac;
      6'd25: return 15'h354e;
      6'd26: return 15'h36e9;
      6'd27: return 15'h387d;
      6'd28: return 15'h3a0a;
      6'd29: return 15'h3b91;
      6'd30: return 15'h3d12;
      6'd31: return 15'h3e8c;
      6'd32: return 15'h4000;
      default: return '0;
    endcase
  endfunction

endmodule
