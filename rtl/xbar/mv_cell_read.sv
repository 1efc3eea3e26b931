module mv_cell_read
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_read_if.reader read,
    mv_cbuf_if.reader cbuf,
    mv_xbar_if.reader xbar
);

  logic reading_q;
  ptr_t ptr_q;
  logic out_valid_q;
  port_mask_t mark_q;

  // bank b is read in phase read_phase(b)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      ptr_q <= '0;
      out_valid_q <= 1'b0;
      mark_q <= '0;
    end else begin
      if (slot.phase == phase_t'(PhDequeue)) begin
        reading_q <= read.valid;
        ptr_q <= read.ptr;
      end
      out_valid_q <= reading_q;
      // the mark comes a cycle after the pointer and goes out with beat 0
      mark_q <= (slot.phase == phase_t'(PhRead) && reading_q) ? read.mark : '0;
    end
  end

  assign cbuf.rd_en = reading_q;
  assign cbuf.rd_beat = beat_t'(slot.phase - phase_t'(PhRead));
  assign cbuf.rd_ptr = ptr_q;

  // read data leaves one cycle after the read
  assign xbar.in_valid[Index] = out_valid_q;
  assign xbar.in_data[Index] = cbuf.rd_data;
  assign xbar.in_mark[Index] = mark_q;

endmodule
