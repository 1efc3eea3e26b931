module mv_stats_bank
  import mv_pkg::*;
#(
    parameter int Entries = 32,
    parameter int Slots = 32,
    parameter int IncWidth = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [Entries-1:0][IncWidth-1:0] inc,
    input logic [Entries-1:0] visit,
    input logic [$clog2(Slots)-1:0] visit_entry,
    input logic zero_sum,
    input logic write_valid,
    input logic [$clog2(Slots)-1:0] write_entry,
    output logic [CounterWidth-1:0] write_data
);

  // an accumulator is emptied once per round of Slots cycles, so it never holds more than that many increments
  localparam int AccWidth = $clog2(Slots * (2 ** IncWidth - 1) + 1);
  localparam int AddrWidth = (Entries > 1) ? $clog2(Entries) : 1;

  typedef logic [AccWidth-1:0] acc_t;

  acc_t [Entries-1:0] acc_q;
  acc_t drained;
  acc_t drained_q;
  logic [CounterWidth-1:0] stored;
  logic [CounterWidth-1:0] sum_q;

  // accumulators
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++)
      acc_q[e] <= (visit[e] ? acc_t'(0) : acc_q[e]) + acc_t'(inc[e]);
    end
  end

  always_comb begin
    drained = '0;
    for (int e = 0; e < Entries; e++) drained = drained | (visit[e] ? acc_q[e] : acc_t'(0));
  end

  // read, add, write
  mv_ram_1r1w #(
      .Depth(Entries),
      .Width(CounterWidth)
  ) u_counters (
      .clk    (clk),
      .wr_en  (write_valid && (32'(write_entry) < Entries)),
      .wr_addr(AddrWidth'(write_entry)),
      .wr_data(sum_q),
      .rd_en  (32'(visit_entry) < Entries),
      .rd_addr(AddrWidth'(visit_entry)),
      .rd_data(stored)
  );

  always_ff @(posedge clk) begin
    drained_q <= drained;
    sum_q <= zero_sum ? '0 : stored + CounterWidth'(drained_q);
  end

  assign write_data = sum_q;

endmodule
