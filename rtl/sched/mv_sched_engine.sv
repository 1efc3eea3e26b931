module mv_sched_engine
  import mv_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       start,
    input  port_mask_t request      [NumPorts],
    input  port_mask_t request_out,
    input  logic       update,
    input  port_mask_t accept_valid,
    input  port_t      accept_out   [NumPorts],
    input  port_mask_t out_new,
    input  port_mask_t drop         [NumPorts],
    output port_mask_t reserve      [NumPorts],
    output port_mask_t reserve_out,
    output port_mask_t in_matched,
    output port_t      match_out    [NumPorts],
    output port_mask_t grant_request[NumPorts],
    output port_mask_t dropped      [NumPorts]
);

  port_mask_t out_matched;

  // reservations and matching state, rows are inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve <= '{default: '0};
      reserve_out <= '0;
      in_matched <= '0;
      out_matched <= '0;
      match_out <= '{default: '0};
    end else if (start) begin
      reserve <= request;
      reserve_out <= request_out;
      in_matched <= '0;
      out_matched <= '0;
      match_out <= '{default: '0};
    end else if (update) begin
      for (int in = 0; in < NumPorts; in++) begin
        reserve[in] <= reserve[in] & ~drop[in];
        if (accept_valid[in]) match_out[in] <= accept_out[in];
      end
      in_matched  <= in_matched | accept_valid;
      out_matched <= out_matched | out_new;
    end
  end

  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      grant_request[in] = in_matched[in] ? '0 : reserve[in] & ~out_matched;
      dropped[in] = update ? reserve[in] & drop[in] : '0;
    end
  end

endmodule
