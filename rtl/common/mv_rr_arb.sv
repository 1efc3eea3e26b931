module mv_rr_arb #(
    parameter int Width = 32
) (
    input  logic [        Width-1:0] request,
    input  logic [$clog2(Width)-1:0] start,
    output logic                     grant_valid,
    output logic [$clog2(Width)-1:0] grant_index
);

  // first request at or after start, wrapping
  logic [2*Width-1:0] doubled;
  logic [2*Width-1:0] masked;

  always_comb begin
    doubled = {request, request};
    masked = doubled & ~((2 * Width)'((64'd1 << start) - 64'd1));
    grant_valid = |request;
    grant_index = '0;
    for (int index = 2 * Width - 1; index >= 0; index--) begin
      if (masked[index]) grant_index = ($clog2(Width))'(index % Width);
    end
  end

endmodule
