module mv_secded_dec
  import mv_secded_pkg::*;
#(
    parameter int DataWidth = 16
) (
    input  logic [code_width(DataWidth)-1:0] code,
    output logic [DataWidth-1:0] data,
    output logic single_error,
    output logic double_error
);

  localparam int CheckBits = check_bits(DataWidth);
  localparam int HammingWidth = DataWidth + CheckBits;

  logic [HammingWidth:1] hamming;
  logic [HammingWidth:1] corrected;
  logic [CheckBits-1:0] syndrome;
  logic parity_error;

  always_comb begin
    int data_index;
    hamming = code[HammingWidth-1:0];
    parity_error = ^code;
    for (int check = 0; check < CheckBits; check++) begin
      logic parity;
      parity = 1'b0;
      for (int position = 1; position <= HammingWidth; position++) begin
        if (((position >> check) & 1) == 1) parity = parity ^ hamming[position];
      end
      syndrome[check] = parity;
    end

    // flip the position the syndrome names when the overall parity agrees
    corrected = hamming;
    for (int position = 1; position <= HammingWidth; position++) begin
      if (parity_error && syndrome == CheckBits'(position)) corrected[position] = ~hamming[position];
    end

    data = '0;
    data_index = 0;
    for (int position = 1; position <= HammingWidth; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[data_index] = corrected[position];
        data_index++;
      end
    end

    single_error = parity_error;
    double_error = !parity_error && (syndrome != '0);
  end

endmodule
