module mv_sched_max_arb #(
    parameter int Ways = 32,
    parameter int KeyBits = 20
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [        Ways-1:0] request,
    input  logic [     KeyBits-1:0] key      [Ways],
    output logic                    win_valid,
    output logic [$clog2(Ways)-1:0] win_index,
    output logic                    win_top
);

  localparam int IndexBits = $clog2(Ways);
  localparam int GroupBits = IndexBits / 2;
  localparam int LocalBits = IndexBits - GroupBits;
  localparam int Groups = 1 << GroupBits;
  localparam int GroupWays = 1 << LocalBits;

  // a node ranks by {valid, key}, the left child wins ties
  typedef struct packed {
    logic valid;
    logic [KeyBits-1:0] key;
    logic [IndexBits-1:0] index;
  } node_t;

  function automatic node_t pick(input node_t left, input node_t right);
    if ({right.valid, right.key} > {left.valid, left.key}) return right;
    return left;
  endfunction

  // stage 1, one subtree per group
  node_t group_best[Groups];
  node_t group_q[Groups];

  for (genvar group = 0; group < Groups; group++) begin : g_group
    always_comb begin
      node_t tree[2*GroupWays-1];
      for (int way = 0; way < GroupWays; way++) begin
        tree[GroupWays-1+way].valid = request[group*GroupWays+way];
        tree[GroupWays-1+way].key   = key[group*GroupWays+way];
        tree[GroupWays-1+way].index = IndexBits'(group * GroupWays + way);
      end
      for (int node = GroupWays - 2; node >= 0; node--) begin
        tree[node] = pick(tree[2*node+1], tree[2*node+2]);
      end
      group_best[group] = tree[0];
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < Groups; group++) begin
      group_q[group].key   <= group_best[group].key;
      group_q[group].index <= group_best[group].index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int group = 0; group < Groups; group++) group_q[group].valid <= 1'b0;
    end else begin
      for (int group = 0; group < Groups; group++) group_q[group].valid <= group_best[group].valid;
    end
  end

  // stage 2, across groups
  logic final_valid;
  logic [IndexBits-1:0] final_index;
  logic final_top;

  always_comb begin
    node_t tree[2*Groups-1];
    for (int group = 0; group < Groups; group++) tree[Groups-1+group] = group_q[group];
    for (int node = Groups - 2; node >= 0; node--) begin
      tree[node] = pick(tree[2*node+1], tree[2*node+2]);
    end
    final_valid = tree[0].valid;
    final_index = tree[0].index;
    final_top   = tree[0].key[KeyBits-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_index <= '0;
      win_top   <= 1'b0;
    end else begin
      win_valid <= final_valid;
      win_index <= final_index;
      win_top   <= final_valid && final_top;
    end
  end

endmodule
