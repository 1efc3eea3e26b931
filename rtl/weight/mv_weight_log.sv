module mv_weight_log
  import mv_pkg::*;
#(
    parameter int Width = 17
) (
    input logic [Width-1:0] value,
    output logic [LogWidth-1:0] result
);

  localparam int TableIndexWidth = 5;
  localparam int RemainderWidth = LogFracWidth - TableIndexWidth;
  localparam int TableFrac = 14;
  localparam int TableWidth = TableFrac + 1;
  localparam int AlignedWidth = Width + LogFracWidth;

  // leading one
  logic [LogIntWidth-1:0] msb;

  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < Width; bit_index++) begin
      if (value[bit_index]) msb = LogIntWidth'(bit_index);
    end
  end

  // mantissa below the leading one
  // the leading one and the bits below the interpolation are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AlignedWidth-1:0] aligned;
  logic [TableWidth-1:0] fraction;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TableIndexWidth-1:0] table_index;
  logic [RemainderWidth-1:0] remainder;
  logic [TableWidth-1:0] base;
  logic [TableWidth-1:0] next;
  logic [TableWidth+RemainderWidth-1:0] step_part;

  assign aligned = {value, LogFracWidth'(0)} << (LogIntWidth'(Width - 1) - msb);
  assign table_index = aligned[AlignedWidth-2-:TableIndexWidth];
  assign remainder = aligned[AlignedWidth-2-TableIndexWidth-:RemainderWidth];
  assign base = log_table({1'b0, table_index});
  assign next = log_table({1'b0, table_index} + 6'd1);
  assign step_part = (TableWidth + RemainderWidth)'(next - base) * (TableWidth + RemainderWidth)'(remainder);
  assign fraction = base + TableWidth'(step_part >> RemainderWidth);

  assign result = {msb, fraction[TableFrac-1-:LogFracWidth]};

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
