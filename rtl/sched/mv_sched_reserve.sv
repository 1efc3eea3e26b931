module mv_sched_reserve
  import mv_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  len_t       voq_len      [NumPorts][NumPorts],
    input  port_mask_t fenced,
    input  port_mask_t out_enable,
    input  port_mask_t committed    [NumPorts],
    input  logic       snapshot,
    input  port_mask_t update_drop  [NumPorts],
    input  logic       commit,
    input  port_mask_t own          [NumPorts],
    input  port_mask_t own_out,
    input  port_mask_t served,
    input  port_mask_t credit_return,
    output port_mask_t request      [NumPorts],
    output port_mask_t request_out,
    output pend_t      pend         [NumPorts][NumPorts],
    output pend_t      pend_out     [NumPorts],
    output credit_t    credit       [NumPorts]
);

  // snapshot requests
  port_mask_t available;

  always_comb begin
    for (int out = 0; out < NumPorts; out++) begin
      available[out] = out_enable[out] && credit[out] > credit_t'(pend_out[out]);
    end
    request_out = '0;
    for (int in = 0; in < NumPorts; in++) begin
      for (int out = 0; out < NumPorts; out++) begin
        request[in][out] = !fenced[in] && available[out] &&
            voq_len[in][out] > len_t'(pend[in][out]) + len_t'(committed[in][out]);
      end
      request_out = request_out | request[in];
    end
  end

  // a snapshot, a mask update and a commit can meet on one counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend <= '{default: '0};
    end else begin
      for (int in = 0; in < NumPorts; in++) begin
        for (int out = 0; out < NumPorts; out++) begin
          pend[in][out] <= pend[in][out]
              + pend_t'(snapshot && request[in][out])
              - pend_t'(update_drop[in][out])
              - pend_t'(commit && own[in][out]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_out <= '{default: '0};
      credit   <= '{default: credit_t'(EgressCells)};
    end else begin
      for (int out = 0; out < NumPorts; out++) begin
        pend_out[out] <= pend_out[out]
            + pend_t'(snapshot && request_out[out])
            - pend_t'(commit && own_out[out]);
        credit[out] <= credit[out] + credit_t'(credit_return[out]) - credit_t'(served[out]);
      end
    end
  end

endmodule
