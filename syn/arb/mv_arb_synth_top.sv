module mv_arb_synth_top #(
    parameter int Ways = 32,
    parameter int KeyBits = 20
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [        Ways-1:0] request,
    input  logic [Ways*KeyBits-1:0] key_flat,
    output logic                    win_valid,
    output logic [$clog2(Ways)-1:0] win_index,
    output logic                    win_top
);

  // registered inputs and outputs, so the arbiter is timed register to register
  logic [Ways-1:0] request_q;
  logic [KeyBits-1:0] key_q[Ways];
  logic win_valid_d;
  logic [$clog2(Ways)-1:0] win_index_d;
  logic win_top_d;

  always_ff @(posedge clk) begin
    request_q <= request;
    for (int way = 0; way < Ways; way++) key_q[way] <= key_flat[way*KeyBits+:KeyBits];
    win_valid <= win_valid_d;
    win_index <= win_index_d;
    win_top   <= win_top_d;
  end

  mv_sched_max_arb #(
      .Ways   (Ways),
      .KeyBits(KeyBits)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (request_q),
      .key      (key_q),
      .win_valid(win_valid_d),
      .win_index(win_index_d),
      .win_top  (win_top_d)
  );

endmodule
