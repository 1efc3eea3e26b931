module mv_ram_view_check #(
    parameter int Depth   = 64,
    parameter int Width   = 32,
    parameter bit OnePort = 1'b1
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned reads,
    output int unsigned errors
);

  localparam int AddrWidth = $clog2(Depth);

  typedef logic [Width-1:0] word_t;
  typedef logic [AddrWidth-1:0] addr_t;

  function automatic word_t random_word();
    word_t word;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | word_t'($urandom);
    end
    return word;
  endfunction

  // few addresses most of the time, so reads meet recent writes
  function automatic addr_t random_addr();
    if ($urandom_range(3) != 0) return addr_t'($urandom_range(7) * (Depth / 8) + $urandom_range(1));
    return addr_t'($urandom);
  endfunction

  logic  write_enable;
  logic  read_enable;
  addr_t write_addr;
  addr_t read_addr;
  word_t write_data;
  word_t read_data;

  always_ff @(negedge clk) begin
    write_enable <= run && ($urandom_range(1) == 0);
    read_enable <= run && ($urandom_range(1) == 0);
    write_addr <= random_addr();
    read_addr <= random_addr();
    write_data <= random_word();
  end

  if (OnePort) begin : g_sp
    logic  en;
    logic  we;
    addr_t addr;

    // one access per cycle, a write wins
    assign en   = write_enable || read_enable;
    assign we   = write_enable;
    assign addr = write_enable ? write_addr : read_addr;

    mv_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(write_data),
        .rdata(read_data)
    );
  end else begin : g_1r1w
    mv_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write_enable),
        .wr_addr(write_addr),
        .wr_data(write_data),
        .rd_en  (read_enable),
        .rd_addr(read_addr),
        .rd_data(read_data)
    );
  end

  // reference memory, the read data holds until the next read
  word_t reference[Depth];
  logic written[Depth];
  word_t expected;
  logic expected_known;
  logic checking;

  always_ff @(posedge clk) begin
    if (!run) begin
      for (int row = 0; row < Depth; row++) written[row] <= 1'b0;
      expected_known <= 1'b0;
      checking <= 1'b0;
      reads <= 0;
      errors <= 0;
    end else begin
      if (checking && expected_known) begin
        reads <= reads + 1;
        if (read_data !== expected) errors <= errors + 1;
      end
      if (read_enable && !(OnePort && write_enable)) begin
        expected <= reference[read_addr];
        expected_known <= written[read_addr];
        checking <= 1'b1;
      end
      if (write_enable) begin
        reference[write_addr] <= write_data;
        written[write_addr]   <= 1'b1;
      end
    end
  end

endmodule
