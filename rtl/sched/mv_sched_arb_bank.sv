module mv_sched_arb_bank
  import mv_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  port_mask_t request  [NumPorts],
    input  key_t       key      [NumPorts][NumPorts],
    input  port_t      pointer  [NumPorts],
    output port_mask_t win_valid,
    output port_t      win_index[NumPorts],
    output port_mask_t win_top
);

  // one arbiter per row, ranked by {key, way at or after the pointer}
  for (genvar row = 0; row < NumPorts; row++) begin : g_row
    logic [KeyWidth:0] ranked[NumPorts];

    always_comb begin
      for (int way = 0; way < NumPorts; way++) begin
        ranked[way] = {key[row][way], port_t'(way) >= pointer[row]};
      end
    end

    mv_sched_max_arb #(
        .Ways   (NumPorts),
        .KeyBits(KeyWidth + 1)
    ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .request  (request[row]),
        .key      (ranked),
        .win_valid(win_valid[row]),
        .win_index(win_index[row]),
        .win_top  (win_top[row])
    );
  end

endmodule
