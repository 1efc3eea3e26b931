module mv_popcount #(
    parameter int Width = 32
) (
    input  logic [        Width-1:0] bits,
    output logic [$clog2(Width+1)-1:0] count
);

  always_comb begin
    count = '0;
    for (int index = 0; index < Width; index++) count = count + bits[index];
  end

endmodule
