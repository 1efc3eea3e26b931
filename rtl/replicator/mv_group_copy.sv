module mv_group_copy
  import mv_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       wr_en,
    input  group_t     wr_group,
    input  port_mask_t wr_bitmap,
    input  logic       rd_en,
    input  group_t     rd_group,
    output port_mask_t rd_bitmap
);

  // Every copy registers its own write so that no single net reaches the
  // macros of all copies. Reset holds the first sweep write (group 0, empty).
  logic write_enable_q;
  group_t write_group_q;
  port_mask_t write_bitmap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_enable_q <= 1'b1;
      write_group_q  <= '0;
      write_bitmap_q <= '0;
    end else begin
      write_enable_q <= wr_en;
      write_group_q  <= wr_group;
      write_bitmap_q <= wr_bitmap;
    end
  end

  mv_ram_1r1w #(
      .Depth(NumGroups),
      .Width(NumPorts)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_enable_q),
      .wr_addr(write_group_q),
      .wr_data(write_bitmap_q),
      .rd_en  (rd_en),
      .rd_addr(rd_group),
      .rd_data(rd_bitmap)
  );

endmodule
