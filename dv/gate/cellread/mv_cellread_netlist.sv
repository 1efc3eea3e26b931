// Takes the place of the cell buffer and the cell reader of a tile, whose one
// synthesized netlist was mapped for the tile's own row 0. The buffer's read
// port is inside the netlist, so the read signals of the bundle stay idle.
module mv_cellread_netlist
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_read_if.reader read,
    mv_cbuf_if.buffer cbuf,
    mv_xbar_if.reader xbar
);

  if (Index != 0) begin : g_index
    $error("the cell read netlist serves row 0 of a tile only");
  end

  assign cbuf.rd_data = '0;

  mv_cellread_pnr_top u_netlist (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_start  (slot.slot_start),
      .phase       (slot.phase),
      .slot_count  (slot.slot_count),
      .cbuf_wr_en  (cbuf.wr_en),
      .cbuf_wr_beat(cbuf.wr_beat),
      .cbuf_wr_ptr (cbuf.wr_ptr),
      .cbuf_wr_data(cbuf.wr_data),
      .read_valid  (read.valid),
      .read_ptr    (read.ptr),
      .read_mark   (read.mark),
      .xbar_valid  (xbar.in_valid[Index]),
      .xbar_data   (xbar.in_data[Index]),
      .xbar_mark   (xbar.in_mark[Index])
  );

endmodule
