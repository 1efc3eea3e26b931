module mv_ingress_checker
  import mv_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input phase_t phase,
    input logic   sweep_done,
    input logic   rx_tvalid,
    input logic   rx_tready,
    input data_t  rx_tdata,
    input keep_t  rx_tkeep,
    input logic   rx_tlast,
    input logic   rx_tuser,
    input logic   in_cell,
    input logic   accept_first,
    input logic   alloc_req,
    input logic   alloc_rsp_valid,
    input logic   lookup_req,
    input logic   lookup_wait,
    input logic   lookup_rsp_valid,
    input logic   elastic_push,
    input logic   elastic_full,
    input logic   write_en,
    input beat_t  write_beat,
    input logic   record_open,
    input logic   record_busy,
    input logic   retire_due,
    input logic   retire_ready,
    input logic   enq_valid,
    input logic   malformed
);

  // immediate forms, also taken by the formal flow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_elastic_room : assert (!(elastic_push && elastic_full));
      a_bank_free : assert (!write_en || phase != read_phase(int'(write_beat)));
      a_record_free : assert (!(record_open && record_busy));
    end
  end

`ifndef SYNTHESIS

  default clocking @(posedge clk);
  endclocking

  // receive port
  a_ready_in_reset :
  assert property (!rst_n |-> !rx_tready);

  a_ready_before_sweep :
  assert property (!sweep_done |-> !rx_tready);

  a_ready_inside_cell :
  assert property (rst_n && sweep_done && in_cell |-> rx_tready);

  a_one_header_per_slot :
  assert property (disable iff (!rst_n) accept_first |=> !accept_first [* SlotCycles - 1]);

  a_rx_known :
  assert property (disable iff (!rst_n) !$isunknown(rx_tvalid));

  a_rx_hold :
  assert property (disable iff (!rst_n) rx_tvalid && !rx_tready |=> rx_tvalid);

  a_rx_stable :
  assert property (disable iff (!rst_n) rx_tvalid && !rx_tready |=> $stable(
      rx_tdata
  ) && $stable(
      rx_tkeep
  ) && $stable(
      rx_tlast
  ) && $stable(
      rx_tuser
  ));

  // admission and lookup handshakes
  a_alloc_spacing :
  assert property (disable iff (!rst_n) alloc_req |=> !alloc_req [* SlotCycles - 1]);

  a_alloc_answer :
  assert property (disable iff (!rst_n) alloc_req |-> ##AllocLatency alloc_rsp_valid);

  a_alloc_no_stray_answer :
  assert property (disable iff (!rst_n) alloc_rsp_valid |-> $past(alloc_req, AllocLatency));

  a_lookup_spacing :
  assert property (disable iff (!rst_n) lookup_req |=> !lookup_req [* SlotCycles - 1]);

  a_lookup_answer :
  assert property (disable iff (!rst_n)
      lookup_req |-> ##[1:GroupLookupMaxLatency] lookup_rsp_valid);

  a_lookup_no_stray_answer :
  assert property (disable iff (!rst_n) lookup_rsp_valid |-> lookup_wait);

  // elastic buffer and banks
  a_elastic_no_overflow :
  assert property (disable iff (!rst_n) elastic_push |-> !elastic_full);

  a_write_outside_read_phase :
  assert property (disable iff (!rst_n) write_en |-> phase != read_phase(int'(write_beat)));

  // cell records and enqueue
  a_record_reuse :
  assert property (disable iff (!rst_n) record_open |-> !record_busy);

  a_ready_when_due :
  assert property (disable iff (!rst_n) retire_due |-> retire_ready);

  a_enq_spacing :
  assert property (disable iff (!rst_n) enq_valid |=> !enq_valid [* SlotCycles - 1]);

  a_malformed_spacing :
  assert property (disable iff (!rst_n) malformed |=> !malformed [* SlotCycles - 1]);

`endif

endmodule

bind mv_ingress mv_ingress_checker u_ingress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .phase           (slot.phase),
    .sweep_done      (sweep_done),
    .rx_tvalid       (rx_tvalid),
    .rx_tready       (rx_tready),
    .rx_tdata        (rx_tdata),
    .rx_tkeep        (rx_tkeep),
    .rx_tlast        (rx_tlast),
    .rx_tuser        (rx_tuser),
    .in_cell         (in_cell_q),
    .accept_first    (accept_first),
    .alloc_req       (alloc.req),
    .alloc_rsp_valid (alloc.rsp_valid),
    .lookup_req      (lookup.req[Index]),
    .lookup_wait     (lookup_wait_q),
    .lookup_rsp_valid(lookup.rsp_valid[Index]),
    .elastic_push    (elastic_push),
    .elastic_full    (elastic_full),
    .write_en        (cbuf.wr_en),
    .write_beat      (cbuf.wr_beat),
    .record_open     (beat_valid_q && beat_first_q),
    .record_busy     (rec_busy_q[beat_tag_q]),
    .retire_due      (retire_due),
    .retire_ready    (retire_ready),
    .enq_valid       (enq.valid),
    .malformed       (stats.malformed[Index])
);
