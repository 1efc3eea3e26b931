module mv_cell_buffer
  import mv_pkg::*;
(
    input logic clk,
    mv_cbuf_if.buffer cbuf
);

  data_t bank_data[SlotCycles];
  beat_t read_beat_q;

  // one bank per beat position
  for (genvar bank = 0; bank < SlotCycles; bank++) begin : g_bank
    logic write_hit;
    logic read_hit;

    assign write_hit = cbuf.wr_en && cbuf.wr_beat == beat_t'(bank);
    assign read_hit  = cbuf.rd_en && cbuf.rd_beat == beat_t'(bank);

    mv_ram_sp #(
        .Depth(CellsPerInput),
        .Width(DataWidth)
    ) u_ram (
        .clk  (clk),
        .en   (write_hit || read_hit),
        .we   (write_hit),
        .addr (write_hit ? cbuf.wr_ptr : cbuf.rd_ptr),
        .wdata(cbuf.wr_data),
        .rdata(bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (cbuf.rd_en) read_beat_q <= cbuf.rd_beat;
  end

  assign cbuf.rd_data = bank_data[read_beat_q];

endmodule
