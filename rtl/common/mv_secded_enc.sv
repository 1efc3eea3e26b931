module mv_secded_enc
  import mv_secded_pkg::*;
#(
    parameter int DataWidth = 16
) (
    input  logic [DataWidth-1:0] data,
    output logic [code_width(DataWidth)-1:0] code
);

  localparam int CheckBits = check_bits(DataWidth);
  localparam int HammingWidth = DataWidth + CheckBits;

  // hamming positions 1..HammingWidth in code[HammingWidth-1:0], overall parity on top
  logic [HammingWidth:1] hamming;

  always_comb begin
    int data_index;
    hamming = '0;
    data_index = 0;
    for (int position = 1; position <= HammingWidth; position++) begin
      if ((position & (position - 1)) != 0) begin
        hamming[position] = data[data_index];
        data_index++;
      end
    end
    for (int check = 0; check < CheckBits; check++) begin
      logic parity;
      parity = 1'b0;
      for (int position = 1; position <= HammingWidth; position++) begin
        if (((position >> check) & 1) == 1 && (position & (position - 1)) != 0) begin
          parity = parity ^ hamming[position];
        end
      end
      hamming[1<<check] = parity;
    end
    code = {^hamming, hamming};
  end

endmodule
