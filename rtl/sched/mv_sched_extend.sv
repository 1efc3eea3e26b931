module mv_sched_extend
  import mv_pkg::*;
(
    input  len_t       voq_len    [NumPorts][NumPorts],
    input  pend_t      pend       [NumPorts][NumPorts],
    input  port_mask_t own        [NumPorts],
    input  port_mask_t match_valid,
    input  port_mask_t ext_cand   [NumPorts],
    input  port_mask_t out_free,
    input  port_mask_t held       [NumPorts],
    input  credit_t    credit     [NumPorts],
    input  pend_t      pend_out   [NumPorts],
    input  port_mask_t own_out,
    input  port_mask_t from_start,
    output port_mask_t grant      [NumPorts],
    output port_mask_t out_valid,
    output port_t      out_src    [NumPorts]
);

  function automatic port_mask_t first_one(input port_mask_t value);
    port_mask_t below;
    below = value;
    for (int shift = 1; shift < NumPorts; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return value & ~(below << 1);
  endfunction

  function automatic port_t encode(input port_mask_t one_hot);
    port_t index;
    index = '0;
    for (int bit_index = 0; bit_index < NumPorts; bit_index++) begin
      if (one_hot[bit_index]) index = index | port_t'(bit_index);
    end
    return index;
  endfunction

  // one rotating-priority arbiter per output, over inputs
  port_mask_t pick[NumPorts];

  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    logic       out_ok;
    port_mask_t candidate;
    port_mask_t upper;

    always_comb begin
      out_ok = out_free[out] && credit[out] > credit_t'(pend_out[out]) - credit_t'(own_out[out]);
      for (int in = 0; in < NumPorts; in++) begin
        candidate[in] = out_ok && match_valid[in] && ext_cand[in][out] && !held[in][out] &&
            voq_len[in][out] > len_t'(pend[in][out]) - len_t'(own[in][out]);
      end
      upper = candidate & from_start;
      pick[out] = (upper != '0) ? first_one(upper) : first_one(candidate);
      out_valid[out] = candidate != '0;
      out_src[out] = encode(pick[out]);
    end
  end

  always_comb begin
    for (int in = 0; in < NumPorts; in++) begin
      for (int out = 0; out < NumPorts; out++) grant[in][out] = pick[out][in];
    end
  end

endmodule
