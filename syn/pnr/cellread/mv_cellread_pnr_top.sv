module mv_cellread_pnr_top
  import mv_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        slot_start,
    input  phase_t      phase,
    input  slot_count_t slot_count,
    input  logic        cbuf_wr_en,
    input  beat_t       cbuf_wr_beat,
    input  ptr_t        cbuf_wr_ptr,
    input  data_t       cbuf_wr_data,
    input  logic        read_valid,
    input  ptr_t        read_ptr,
    input  port_mask_t  read_mark,
    output logic        xbar_valid,
    output data_t       xbar_data,
    output port_mask_t  xbar_mark
);

  localparam int Row = 0;

  mv_slot_if slot ();
  mv_xbar_if xbar ();
  mv_read_if read ();
  mv_cbuf_if cbuf ();

  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;

  assign cbuf.wr_en = cbuf_wr_en;
  assign cbuf.wr_beat = cbuf_wr_beat;
  assign cbuf.wr_ptr = cbuf_wr_ptr;
  assign cbuf.wr_data = cbuf_wr_data;

  assign read.valid = read_valid;
  assign read.ptr = read_ptr;
  assign read.mark = read_mark;

  assign xbar_valid = xbar.in_valid[Row];
  assign xbar_data = xbar.in_data[Row];
  assign xbar_mark = xbar.in_mark[Row];

  mv_cell_buffer u_cell_buffer (
      .clk (clk),
      .cbuf(cbuf.buffer)
  );

  mv_cell_read #(
      .Index(Row)
  ) u_cell_read (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.unit),
      .read (read.reader),
      .cbuf (cbuf.reader),
      .xbar (xbar.reader)
  );

endmodule
