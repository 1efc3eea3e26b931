module mv_weight_decay
  import mv_pkg::*;
#(
    parameter int IntervalWidth = 7,
    parameter int DecayWidth = 25
) (
    input logic clk,
    input logic [IntervalWidth-1:0] interval,
    input logic [IntervalWidth-1:0] span,
    input logic single,
    input logic [RateShiftWidth-1:0] rate_shift,
    output logic [DecayWidth-1:0] decay,
    output logic [DecayWidth-1:0] share
);

  localparam int DecayFrac = DecayWidth - 1;
  localparam int ShiftFrac = 28;
  localparam int ShiftWidth = ShiftFrac + 1;
  localparam int ExponentWidth = IntervalWidth + ShiftWidth;
  localparam int WholeWidth = ExponentWidth - ShiftFrac;
  localparam int ExpIndexWidth = 6;
  localparam int ExpEntries = 1 << ExpIndexWidth;
  localparam int RemainderWidth = 12;
  localparam int StepWidth = 18;
  localparam int StepPartWidth = StepWidth + RemainderWidth;
  localparam int ProductWidth = 2 * DecayWidth;
  localparam int DroppedWidth = ShiftFrac - ExpIndexWidth - RemainderWidth;
  localparam int Stages = 3;

  // power 0 decays the state over the interval, and power 1 weighs the
  // arrivals, exactly for a single arrival at the start of its span and
  // spread evenly over the span otherwise
  localparam int Powers = 2;

  localparam logic [ExpEntries-1:0][StepWidth-1:0] StepTable = step_values();

  // the shift constant is registered from the configuration one cycle ahead
  // of the interval, so the table lookup does not share a cycle with the
  // multiplier. The shift is static between applies, and every use below is
  // delayed to match.
  logic [RateShiftWidth-1:0] rate_shift_q[Stages+1];
  logic [ShiftWidth-1:0] shift_constant_q;
  logic [IntervalWidth-1:0] length[Powers];
  logic [DecayWidth-1:0] power_q[Powers];
  logic [IntervalWidth-1:0] span_q[Stages-1];
  logic single_q[Stages];

  assign length[0] = interval;
  assign length[1] = (single && (span != '0)) ? span - IntervalWidth'(1) : span;

  always_ff @(posedge clk) begin
    shift_constant_q <= shift_table(rate_shift);
    rate_shift_q[0]  <= rate_shift;
    for (int stage = 1; stage <= Stages; stage++) rate_shift_q[stage] <= rate_shift_q[stage-1];
  end

  always_ff @(posedge clk) begin
    span_q[0]   <= span;
    single_q[0] <= single;
    for (int stage = 1; stage < Stages - 1; stage++) span_q[stage] <= span_q[stage-1];
    for (int stage = 1; stage < Stages; stage++) single_q[stage] <= single_q[stage-1];
  end

  for (genvar power = 0; power < Powers; power++) begin : g_power
    // exponent n * -log2(1 - 2^-k)
    logic [ExponentWidth-1:DroppedWidth] exponent;
    logic [ExponentWidth-1:DroppedWidth] exponent_q;
    logic all_gone_q;

    assign exponent = (ExponentWidth - DroppedWidth)'(
        (ExponentWidth'(length[power]) * ExponentWidth'(shift_constant_q)) >> DroppedWidth);

    always_ff @(posedge clk) begin
      exponent_q <= exponent;
      all_gone_q <= (rate_shift_q[0] == '0) && (length[power] != '0);
    end

    // 2^-exponent from the table, step times remainder
    logic [WholeWidth-1:0] whole;
    logic [ExpIndexWidth-1:0] exp_index;
    logic [RemainderWidth-1:0] remainder;
    logic [DecayWidth-1:0] base_q;
    logic [StepWidth-1:0] step_part_q;
    logic [WholeWidth-1:0] whole_q;
    logic gone_q;

    assign whole = exponent_q[ExponentWidth-1:ShiftFrac];
    assign exp_index = exponent_q[ShiftFrac-1-:ExpIndexWidth];
    assign remainder = exponent_q[ShiftFrac-ExpIndexWidth-1-:RemainderWidth];

    always_ff @(posedge clk) begin
      base_q <= exp_table({1'b0, exp_index});
      step_part_q <= StepWidth'((StepPartWidth'(StepTable[exp_index]) * StepPartWidth'(remainder)) >> RemainderWidth);
      whole_q <= whole;
      gone_q <= all_gone_q || (whole >= WholeWidth'(DecayWidth));
    end

    // interpolated mantissa, shifted by the whole part
    logic [DecayWidth-1:0] mantissa;

    assign mantissa = base_q - DecayWidth'(step_part_q);

    always_ff @(posedge clk) power_q[power] <= gone_q ? '0 : mantissa >> whole_q;
  end

  // share D^(m-1) 2^-k of one arrival, or (1 - D^m) / m of each of several
  logic [  DecayWidth-1:0] recip_q;
  logic [ProductWidth-1:0] share_product;

  always_ff @(posedge clk) recip_q <= recip_table(span_q[Stages-2]);

  assign share_product = ((ProductWidth'(1) << DecayFrac) - ProductWidth'(power_q[1])) * ProductWidth'(recip_q);

  always_ff @(posedge clk) begin
    decay <= power_q[0];
    share <= single_q[Stages-1] ? power_q[1] >> rate_shift_q[Stages] : DecayWidth'(share_product >> DecayFrac);
  end

  function automatic logic [ExpEntries-1:0][StepWidth-1:0] step_values();
    for (int index = 0; index < ExpEntries; index++) begin
      step_values[index] = StepWidth'(exp_table(7'(index)) - exp_table(7'(index + 1)));
    end
  endfunction

  // 2^-(index/64), 24 fraction bits
  function automatic logic [24:0] exp_table(input logic [6:0] index);
    case (index)
      7'd0: return 25'h1000000;
      7'd1: return 25'hfd3e0c;
      7'd2: return 25'hfa83b3;
      7'd3: return 25'hf7d0df;
      7'd4: return 25'hf5257d;
      7'd5: return 25'hf28177;
      7'd6: return 25'hefe4ba;
      7'd7: return 25'hed4f30;
      7'd8: return 25'heac0c7;
      7'd9: return 25'he8396a;
      7'd10: return 25'he5b907;
      7'd11: return 25'he33f89;
      7'd12: return 25'he0ccdf;
      7'd13: return 25'hde60f5;
      7'd14: return 25'hdbfbb8;
      7'd15: return 25'hd99d16;
      7'd16: return 25'hd744fd;
      7'd17: return 25'hd4f35b;
      7'd18: return 25'hd2a81e;
      7'd19: return 25'hd06334;
      7'd20: return 25'hce248c;
      7'd21: return 25'hcbec15;
      7'd22: return 25'hc9b9be;
      7'd23: return 25'hc78d75;
      7'd24: return 25'hc5672a;
      7'd25: return 25'hc346cd;
      7'd26: return 25'hc12c4d;
      7'd27: return 25'hbf179a;
      7'd28: return 25'hbd08a4;
      7'd29: return 25'hbaff5b;
      7'd30: return 25'hb8fbaf;
      7'd31: return 25'hb6fd92;
      7'd32: return 25'hb504f3;
      7'd33: return 25'hb311c4;
      7'd34: return 25'hb123f6;
      7'd35: return 25'haf3b79;
      7'd36: return 25'had583f;
      7'd37: return 25'hab7a3a;
      7'd38: return 25'ha9a15b;
      7'd39: return 25'ha7cd94;
      7'd40: return 25'ha5fed7;
      7'd41: return 25'ha43516;
      7'd42: return 25'ha27043;
      7'd43: return 25'ha0b051;
      7'd44: return 25'h9ef532;
      7'd45: return 25'h9d3eda;
      7'd46: return 25'h9b8d3a;
      7'd47: return 25'h99e046;
      7'd48: return 25'h9837f0;
      7'd49: return 25'h96942d;
      7'd50: return 25'h94f4f0;
      7'd51: return 25'h935a2b;
      7'd52: return 25'h91c3d3;
      7'd53: return 25'h9031dc;
      7'd54: return 25'h8ea43a;
      7'd55: return 25'h8d1adf;
      7'd56: return 25'h8b95c2;
      7'd57: return 25'h8a14d5;
      7'd58: return 25'h88980f;
      7'd59: return 25'h871f62;
      7'd60: return 25'h85aac3;
      7'd61: return 25'h843a29;
      7'd62: return 25'h82cd87;
      7'd63: return 25'h8164d2;
      7'd64: return 25'h800000;
      default: return '0;
    endcase
  endfunction

  // -log2(1 - 2^-k), 28 fraction bits
  function automatic logic [28:0] shift_table(input logic [3:0] index);
    case (index)
      4'd0: return 29'h0;
      4'd1: return 29'h10000000;
      4'd2: return 29'h6a3fe5c;
      4'd3: return 29'h3151301;
      4'd4: return 29'h17d6049;
      4'd5: return 29'hbb9ca6;
      4'd6: return 29'h5d0fba;
      4'd7: return 29'h2e58f7;
      4'd8: return 29'h1720da;
      4'd9: return 29'hb8d87;
      4'd10: return 29'h5c60b;
      4'd11: return 29'h2e2d7;
      4'd12: return 29'h17160;
      4'd13: return 29'hb8ad;
      4'd14: return 29'h5c56;
      4'd15: return 29'h2e2b;
      default: return '0;
    endcase
  endfunction

  // 1/n, 24 fraction bits
  function automatic logic [24:0] recip_table(input logic [6:0] index);
    case (index)
      7'd0: return 25'h0;
      7'd1: return 25'h1000000;
      7'd2: return 25'h800000;
      7'd3: return 25'h555555;
      7'd4: return 25'h400000;
      7'd5: return 25'h333333;
      7'd6: return 25'h2aaaab;
      7'd7: return 25'h249249;
      7'd8: return 25'h200000;
      7'd9: return 25'h1c71c7;
      7'd10: return 25'h19999a;
      7'd11: return 25'h1745d1;
      7'd12: return 25'h155555;
      7'd13: return 25'h13b13b;
      7'd14: return 25'h124925;
      7'd15: return 25'h111111;
      7'd16: return 25'h100000;
      7'd17: return 25'hf0f0f;
      7'd18: return 25'he38e4;
      7'd19: return 25'hd7943;
      7'd20: return 25'hccccd;
      7'd21: return 25'hc30c3;
      7'd22: return 25'hba2e9;
      7'd23: return 25'hb2164;
      7'd24: return 25'haaaab;
      7'd25: return 25'ha3d71;
      7'd26: return 25'h9d89e;
      7'd27: return 25'h97b42;
      7'd28: return 25'h92492;
      7'd29: return 25'h8d3dd;
      7'd30: return 25'h88889;
      7'd31: return 25'h84211;
      7'd32: return 25'h80000;
      7'd33: return 25'h7c1f0;
      7'd34: return 25'h78788;
      7'd35: return 25'h75075;
      7'd36: return 25'h71c72;
      7'd37: return 25'h6eb3e;
      7'd38: return 25'h6bca2;
      7'd39: return 25'h69069;
      7'd40: return 25'h66666;
      7'd41: return 25'h63e70;
      7'd42: return 25'h61862;
      7'd43: return 25'h5f418;
      7'd44: return 25'h5d174;
      7'd45: return 25'h5b05b;
      7'd46: return 25'h590b2;
      7'd47: return 25'h57262;
      7'd48: return 25'h55555;
      7'd49: return 25'h53978;
      7'd50: return 25'h51eb8;
      7'd51: return 25'h50505;
      7'd52: return 25'h4ec4f;
      7'd53: return 25'h4d487;
      7'd54: return 25'h4bda1;
      7'd55: return 25'h4a790;
      7'd56: return 25'h49249;
      7'd57: return 25'h47dc1;
      7'd58: return 25'h469ee;
      7'd59: return 25'h456c8;
      7'd60: return 25'h44444;
      7'd61: return 25'h4325c;
      7'd62: return 25'h42108;
      7'd63: return 25'h41041;
      7'd64: return 25'h40000;
      7'd65: return 25'h3f03f;
      7'd66: return 25'h3e0f8;
      7'd67: return 25'h3d226;
      7'd68: return 25'h3c3c4;
      7'd69: return 25'h3b5cc;
      7'd70: return 25'h3a83b;
      7'd71: return 25'h39b0b;
      7'd72: return 25'h38e39;
      7'd73: return 25'h381c1;
      7'd74: return 25'h3759f;
      7'd75: return 25'h369d0;
      7'd76: return 25'h35e51;
      7'd77: return 25'h3531e;
      7'd78: return 25'h34835;
      7'd79: return 25'h33d92;
      7'd80: return 25'h33333;
      7'd81: return 25'h32916;
      7'd82: return 25'h31f38;
      7'd83: return 25'h31597;
      7'd84: return 25'h30c31;
      7'd85: return 25'h30303;
      7'd86: return 25'h2fa0c;
      7'd87: return 25'h2f14a;
      7'd88: return 25'h2e8ba;
      7'd89: return 25'h2e05c;
      7'd90: return 25'h2d82e;
      7'd91: return 25'h2d02d;
      7'd92: return 25'h2c859;
      7'd93: return 25'h2c0b0;
      7'd94: return 25'h2b931;
      7'd95: return 25'h2b1da;
      7'd96: return 25'h2aaab;
      7'd97: return 25'h2a3a1;
      7'd98: return 25'h29cbc;
      7'd99: return 25'h295fb;
      7'd100: return 25'h28f5c;
      7'd101: return 25'h288df;
      7'd102: return 25'h28283;
      7'd103: return 25'h27c46;
      7'd104: return 25'h27627;
      7'd105: return 25'h27027;
      7'd106: return 25'h26a44;
      7'd107: return 25'h2647c;
      7'd108: return 25'h25ed1;
      7'd109: return 25'h2593f;
      7'd110: return 25'h253c8;
      7'd111: return 25'h24e6a;
      7'd112: return 25'h24925;
      7'd113: return 25'h243f7;
      7'd114: return 25'h23ee1;
      7'd115: return 25'h239e1;
      7'd116: return 25'h234f7;
      7'd117: return 25'h23023;
      7'd118: return 25'h22b64;
      7'd119: return 25'h226b9;
      7'd120: return 25'h22222;
      7'd121: return 25'h21d9f;
      7'd122: return 25'h2192e;
      7'd123: return 25'h214d0;
      7'd124: return 25'h21084;
      7'd125: return 25'h20c4a;
      7'd126: return 25'h20821;
      7'd127: return 25'h20408;
      default: return '0;
    endcase
  endfunction

endmodule
