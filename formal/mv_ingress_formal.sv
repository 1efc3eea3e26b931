module mv_ingress_formal
  import mv_pkg::*;
(
    input logic clk,
    input phase_t phase_any,
    input logic sweep_done_any,
    input logic rx_tvalid_any,
    input data_t rx_tdata_any,
    input keep_t rx_tkeep_any,
    input logic rx_tlast_any,
    input logic rx_tuser_any,
    input logic alloc_ok_any,
    input ptr_t alloc_ptr_any,
    input logic lookup_answer_any,
    input port_mask_t lookup_bitmap_any
);

  localparam int AgeWidth = $clog2(GroupLookupMaxLatency + 1);

  typedef logic [AgeWidth-1:0] age_t;

  logic rst_n = 1'b0;

  // reset in the first cycle only
  always_ff @(posedge clk) rst_n <= 1'b1;

  mv_slot_if slot ();
  mv_alloc_if alloc ();
  mv_group_lookup_if lookup ();
  mv_enq_req_if enq ();
  mv_cbuf_if cbuf ();
  mv_stats_if stats ();
  logic   rx_tready;

  // slot phase from any starting value
  phase_t phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= phase_any;
    else phase_q <= phase_q + phase_t'(1);
  end

  assign slot.phase = phase_q;
  assign slot.slot_start = (phase_q == '0);
  assign slot.slot_count = '0;

  mv_ingress #(
      .Index(0)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot),
      .sweep_done(sweep_done_any),
      .rx_tvalid (rx_tvalid_any),
      .rx_tready (rx_tready),
      .rx_tdata  (rx_tdata_any),
      .rx_tkeep  (rx_tkeep_any),
      .rx_tlast  (rx_tlast_any),
      .rx_tuser  (rx_tuser_any),
      .alloc     (alloc),
      .lookup    (lookup),
      .enq       (enq),
      .cbuf      (cbuf),
      .stats     (stats)
  );

  // The receive port is left free. The unit samples it only on a transfer, so
  // this covers every AXI4-Stream source, and sweep_done may fall at any time.

  // admission answers exactly AllocLatency cycles after the request
  logic [AllocLatency-1:0] alloc_request_q;

  always_ff @(posedge clk) begin
    if (!rst_n) alloc_request_q <= '0;
    else alloc_request_q <= {alloc_request_q[AllocLatency-2:0], alloc.req};
  end

  assign alloc.rsp_valid = alloc_request_q[AllocLatency-1];
  assign alloc.rsp_ok = alloc_ok_any;
  assign alloc.rsp_ptr = alloc_ptr_any;

  // group lookup answers 1 to GroupLookupMaxLatency cycles after the request
  logic lookup_pending_q;
  age_t lookup_age_q;
  logic lookup_answer;

  assign lookup_answer = lookup_pending_q
      && (lookup_answer_any || lookup_age_q == age_t'(GroupLookupMaxLatency));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_pending_q <= 1'b0;
      lookup_age_q <= '0;
    end else if (lookup.req[0]) begin
      lookup_pending_q <= 1'b1;
      lookup_age_q <= age_t'(1);
    end else if (lookup_answer) begin
      lookup_pending_q <= 1'b0;
    end else if (lookup_pending_q) begin
      lookup_age_q <= lookup_age_q + age_t'(1);
    end
  end

  always_comb begin
    lookup.rsp_valid = '0;
    lookup.rsp_valid[0] = lookup_answer;
    for (int port = 0; port < NumPorts; port++) lookup.rsp_bitmap[port] = lookup_bitmap_any;
  end

  // a record is complete by the cycle it falls due
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_lookup_spacing : assert (!lookup.req[0] || !lookup_pending_q || lookup_answer);
      a_ready_when_due : assert (!dut.retire_due || dut.retire_ready);
    end
  end

  // The readiness rule as the design writes it. Every retirement follows it,
  // so a copy of the unit with another readiness expression that passes this
  // proof retires in the same cycles and has the same outputs.
  logic ready_as_designed;

  assign ready_as_designed = dut.rec_decided_q[dut.retire_tag_q]
      && dut.rec_mapped_q[dut.retire_tag_q] && dut.rec_ended_q[dut.retire_tag_q]
      && dut.rec_drained_q[dut.retire_tag_q];

  always_ff @(posedge clk) begin
    if (rst_n) a_retire_as_designed : assert (dut.retire == (dut.retire_due && ready_as_designed));
  end

  // the answer models against the unit's own wait state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_alloc_model : assert (alloc_request_q == dut.alloc_wait_q);
      a_lookup_model : assert (lookup_pending_q == dut.lookup_wait_q);
      a_lookup_age :
      assert (!lookup_pending_q || (lookup_age_q != '0
          && lookup_age_q <= age_t'(GroupLookupMaxLatency)));
      a_lookup_deadline :
      assert (!lookup_pending_q || int'(lookup_age_q)
          + int'(dut.rec_wait_q[dut.lookup_tag_q]) >= dut.OpenWait);
    end
  end

  // the checker's record invariants, which make a_ready_when_due inductive
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_oldest_window : assert (dut.u_ingress_checker.g_records.oldest_window);
      a_open_hold : assert (dut.u_ingress_checker.g_records.open_hold);
      a_beat_current : assert (dut.u_ingress_checker.g_records.beat_current);
      a_head_hold : assert (dut.u_ingress_checker.g_records.head_hold);
      a_head_current : assert (dut.u_ingress_checker.g_records.head_current);
      a_head_undecided : assert (dut.u_ingress_checker.g_records.head_undecided);
      a_alloc_stages : assert (dut.u_ingress_checker.g_records.alloc_stages);
      a_overrun_in_cell : assert (dut.u_ingress_checker.g_records.overrun_in_cell);
      a_in_cell_busy : assert (dut.u_ingress_checker.g_records.in_cell_busy);
      a_previous_window : assert (dut.u_ingress_checker.g_records.previous_window);
      a_current_wait : assert (dut.u_ingress_checker.g_records.current_wait);
      a_current_wait_late : assert (dut.u_ingress_checker.g_records.current_wait_late);
      a_current_ended : assert (dut.u_ingress_checker.g_records.current_ended);
      a_busy_window : assert (dut.u_ingress_checker.g_records.busy_window);
      a_record_decided : assert (&dut.u_ingress_checker.g_records.record_decided);
      a_record_admitted : assert (&dut.u_ingress_checker.g_records.record_admitted);
      a_record_mapped : assert (&dut.u_ingress_checker.g_records.record_mapped);
      a_lookup_record : assert (dut.u_ingress_checker.g_records.lookup_record);
      a_elastic_pointers : assert (dut.u_ingress_checker.g_records.elastic_pointers);
      a_beat_flags : assert (dut.u_ingress_checker.g_records.beat_flags);
      a_unpushed_beat : assert (dut.u_ingress_checker.g_records.unpushed_beat);
      a_overrun_late : assert (dut.u_ingress_checker.g_records.overrun_late);
      a_beat_count : assert (dut.u_ingress_checker.g_records.beat_count);
      a_push_order : assert (dut.u_ingress_checker.g_records.push_order);
      a_in_cell_last : assert (dut.u_ingress_checker.g_records.in_cell_last);
      a_previous_last : assert (dut.u_ingress_checker.g_records.previous_last);
      a_current_last : assert (dut.u_ingress_checker.g_records.current_last);
      a_final_pending : assert (dut.u_ingress_checker.g_records.final_pending);
      a_drained_current : assert (dut.u_ingress_checker.g_records.drained_current);
      a_drained_previous : assert (dut.u_ingress_checker.g_records.drained_previous);
      a_undrained_previous : assert (dut.u_ingress_checker.g_records.undrained_previous);
      a_undrained_current : assert (dut.u_ingress_checker.g_records.undrained_current);
      a_entry_owner : assert (&dut.u_ingress_checker.g_records.entry_owner);
      a_entry_last_beat : assert (&dut.u_ingress_checker.g_records.entry_last_beat);
      a_entry_order : assert (&dut.u_ingress_checker.g_records.entry_order);
      a_previous_drain : assert (dut.u_ingress_checker.g_records.previous_drain);
      a_current_drain : assert (dut.u_ingress_checker.g_records.current_drain);
      a_early_count : assert (dut.u_ingress_checker.g_records.early_count);
      a_early_drain : assert (dut.u_ingress_checker.g_records.early_drain);
      a_late_short_drain : assert (dut.u_ingress_checker.g_records.late_short_drain);
      a_tight_lag : assert (dut.u_ingress_checker.g_records.tight_lag);
      a_ended_drain : assert (dut.u_ingress_checker.g_records.ended_drain);
    end
  end

  // retirements, one with its last beat drained in the cycle before
  logic retire_drained_q;

  always_ff @(posedge clk) retire_drained_q <= dut.rec_drained_q[dut.retire_tag_q];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_retire_admitted : cover (dut.retire && dut.rec_admitted_q[dut.retire_tag_q]);
      c_lookup_last_cycle : cover (lookup_answer && !lookup_answer_any);
      c_retire_just_drained :
      cover (dut.retire && !retire_drained_q && dut.rec_admitted_q[dut.retire_tag_q]);
      c_discard_at_end : cover (dut.discard_at_end && !dut.end_answered);
      c_discard_at_answer : cover (dut.discard_at_answer);
      c_discard_same_cycle : cover (dut.discard_at_end && dut.end_answered);
    end
  end

endmodule
