module mv_ingress
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    input logic sweep_done,
    input logic rx_tvalid,
    output logic rx_tready,
    input data_t rx_tdata,
    input keep_t rx_tkeep,
    input logic rx_tlast,
    input logic rx_tuser,
    mv_alloc_if.ingress alloc,
    mv_group_lookup_if.ingress lookup,
    mv_enq_req_if.ingress enq,
    mv_cbuf_if.ingress cbuf,
    mv_stats_if.ingress stats
);

  // Beats wait here for the allocation answer and for a free bank. The worst
  // case is five beats: four arrive before the answer is registered and one
  // more while a bank read blocks the head.
  localparam int ElasticDepth = 6;
  localparam int Records = 4;
  localparam int TagWidth = $clog2(Records);
  localparam int HoldWidth = $clog2(SlotCycles);
  localparam beat_t LastBeat = beat_t'(SlotCycles - 1);

  // A cell retires exactly QueueDelay - 1 cycles after its last beat, or after the cycle in which
  // a cell of S beats would have ended, whichever is later. The worst case of the final beat's
  // drain is six cycles after the last beat, so every record is ready by then, and the replicator
  // queues the cell in the first slot that starts at least QueueDelay cycles after its last beat.
  localparam int QueueDelay = 8;
  localparam int OpenWait = SlotCycles + QueueDelay - 4;
  localparam int EndWait = QueueDelay - 3;
  localparam int WaitWidth = $clog2(OpenWait + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [HoldWidth-1:0] hold_t;
  typedef logic [WaitWidth-1:0] wait_t;

  typedef struct packed {
    data_t data;
    beat_t beat;
    tag_t  tag;
    logic  final_beat;
  } elastic_t;

  // receive framing
  logic  in_cell_q;
  logic  overrun_q;
  beat_t beat_index_q;
  hold_t start_hold_q;
  tag_t  rx_tag_q;

  // the first cell after reset takes record 0
  logic  accept;
  logic  accept_first;
  beat_t accept_beat;
  tag_t  accept_tag;
  logic  accept_bad;

  assign rx_tready = rst_n && sweep_done && (in_cell_q || start_hold_q == '0);
  assign accept = rx_tvalid && rx_tready;
  assign accept_first = accept && !in_cell_q;
  assign accept_beat = in_cell_q ? beat_index_q : '0;
  assign accept_tag = in_cell_q ? rx_tag_q : rx_tag_q + tag_t'(1);
  assign accept_bad = !(&rx_tkeep) || rx_tuser || (rx_tlast != (accept_beat == LastBeat));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_cell_q <= 1'b0;
      overrun_q <= 1'b0;
      beat_index_q <= '0;
      start_hold_q <= '0;
      rx_tag_q <= '1;
    end else begin
      if (accept_first) start_hold_q <= hold_t'(SlotCycles - 1);
      else if (start_hold_q != '0) start_hold_q <= start_hold_q - hold_t'(1);

      if (accept) begin
        in_cell_q <= !rx_tlast;
        beat_index_q <= accept_beat + beat_t'(1);
        rx_tag_q <= accept_tag;
        if (rx_tlast) overrun_q <= 1'b0;
        else if (accept_beat == LastBeat) overrun_q <= 1'b1;
      end
    end
  end

  // accepted beat register
  logic  beat_valid_q;
  logic  beat_first_q;
  logic  beat_push_q;
  logic  beat_final_q;
  logic  beat_end_q;
  logic  beat_bad_q;
  beat_t beat_q;
  tag_t  beat_tag_q;
  data_t beat_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_push_q <= 1'b0;
      beat_final_q <= 1'b0;
      beat_end_q <= 1'b0;
      beat_bad_q <= 1'b0;
      beat_q <= '0;
      beat_tag_q <= '0;
    end else begin
      beat_valid_q <= accept;
      beat_first_q <= accept_first;
      beat_push_q <= accept && !overrun_q;
      beat_final_q <= rx_tlast || accept_beat == LastBeat;
      beat_end_q <= rx_tlast;
      beat_bad_q <= accept_bad && !overrun_q;
      beat_q <= accept_beat;
      beat_tag_q <= accept_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) beat_data_q <= rx_tdata;
  end

  // header checks
  /* verilator lint_off UNUSEDSIGNAL */
  // the flow hash is stored with the cell and not decoded here
  header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DestWidth-1:0] destination;
  logic crc_ok;
  logic reserved_ok;
  logic range_ok;
  logic length_ok;

  assign header = header_t'(beat_data_q[HeaderWidth-1:0]);
  assign destination = {header.dest_high, header.dest_low};
  assign crc_ok = {header.crc_high, header.crc_low} == header_crc(beat_data_q[HeaderWidth-1:0]);
  assign reserved_ok = header.reserved_flags == '0 && header.reserved_dest == '0
      && header.reserved_tail == '0;
  assign range_ok = header.multicast ? {1'b0, destination} < (DestWidth + 1)'(NumGroups)
      : {1'b0, destination} < (DestWidth + 1)'(NumPorts);
  assign length_ok = header.payload_len != '0
      && header.payload_len <= PayloadLenWidth'(PayloadMaxBytes);

  logic   head_valid_q;
  logic   head_ok_q;
  logic   head_multicast_q;
  class_t head_class_q;
  group_t head_destination_q;
  tag_t   head_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_ok_q <= 1'b0;
      head_multicast_q <= 1'b0;
      head_class_q <= '0;
      head_destination_q <= '0;
      head_tag_q <= '0;
    end else begin
      head_valid_q <= beat_valid_q && beat_first_q;
      head_ok_q <= crc_ok && reserved_ok && range_ok && length_ok;
      head_multicast_q <= header.multicast;
      head_class_q <= header.cls;
      head_destination_q <= group_t'(destination);
      head_tag_q <= beat_tag_q;
    end
  end

  logic head_pass;
  logic head_lookup;
  port_mask_t head_unicast_bitmap;

  assign head_pass = head_valid_q && head_ok_q;
  assign head_lookup = head_pass && head_multicast_q;
  assign head_unicast_bitmap = port_mask_t'(1) << head_destination_q[PortWidth-1:0];

  // admission and group lookup requests
  assign alloc.req = head_pass;
  assign alloc.req_class = head_class_q;
  assign lookup.req[Index] = head_lookup;
  assign lookup.group[Index] = head_destination_q;

  logic [AllocLatency-1:0] alloc_wait_q;
  tag_t alloc_tag_q[AllocLatency];
  logic lookup_wait_q;
  tag_t lookup_tag_q;
  logic alloc_answer;
  logic lookup_answer;

  assign alloc_answer  = alloc_wait_q[AllocLatency-1];
  assign lookup_answer = lookup_wait_q && lookup.rsp_valid[Index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_wait_q  <= '0;
      lookup_wait_q <= 1'b0;
      lookup_tag_q  <= '0;
      for (int stage = 0; stage < AllocLatency; stage++) alloc_tag_q[stage] <= '0;
    end else begin
      alloc_wait_q   <= {alloc_wait_q[AllocLatency-2:0], head_pass};
      alloc_tag_q[0] <= head_tag_q;
      for (int stage = 1; stage < AllocLatency; stage++) begin
        alloc_tag_q[stage] <= alloc_tag_q[stage-1];
      end

      if (head_lookup) begin
        lookup_wait_q <= 1'b1;
        lookup_tag_q  <= head_tag_q;
      end else if (lookup_answer) begin
        lookup_wait_q <= 1'b0;
      end
    end
  end

  // elastic buffer
  elastic_t push_entry;
  elastic_t head_entry;
  logic elastic_push;
  logic elastic_pop;
  logic elastic_full;
  logic elastic_empty;

  assign push_entry = '{
          data: beat_data_q,
          beat: beat_q,
          tag: beat_tag_q,
          final_beat: beat_final_q
      };
  assign elastic_push = beat_valid_q && beat_push_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy is not needed, fullness is checked instead
  mv_fifo #(
      .Depth(ElasticDepth),
      .Width($bits(elastic_t))
  ) u_elastic (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (elastic_push),
      .push_data(push_entry),
      .full     (elastic_full),
      .pop      (elastic_pop),
      .pop_data (head_entry),
      .empty    (elastic_empty),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // cell records, one per cell in flight
  logic [Records-1:0] rec_busy_q;
  logic [Records-1:0] rec_header_ok_q;
  logic [Records-1:0] rec_decided_q;
  logic [Records-1:0] rec_admitted_q;
  logic [Records-1:0] rec_mapped_q;
  logic [Records-1:0] rec_ended_q;
  logic [Records-1:0] rec_drained_q;
  logic [Records-1:0] rec_bad_q;
  class_t rec_class_q[Records];
  ptr_t rec_ptr_q[Records];
  port_mask_t rec_bitmap_q[Records];
  wait_t rec_wait_q[Records];

  // bank writes, kept out of each bank's read phase
  phase_t write_phase;
  logic head_write;
  logic bank_free;

  assign write_phase = slot.phase + phase_t'(1);
  assign head_write = rec_admitted_q[head_entry.tag];
  assign bank_free = write_phase != read_phase(int'(head_entry.beat));
  assign elastic_pop = !elastic_empty && rec_decided_q[head_entry.tag]
      && (!head_write || bank_free);

  logic  write_en_q;
  beat_t write_beat_q;
  ptr_t  write_ptr_q;
  data_t write_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) write_en_q <= 1'b0;
    else write_en_q <= elastic_pop && head_write;
  end

  always_ff @(posedge clk) begin
    if (elastic_pop) begin
      write_beat_q <= head_entry.beat;
      write_ptr_q  <= rec_ptr_q[head_entry.tag];
      write_data_q <= head_entry.data;
    end
  end

  assign cbuf.wr_en   = write_en_q;
  assign cbuf.wr_beat = write_beat_q;
  assign cbuf.wr_ptr  = write_ptr_q;
  assign cbuf.wr_data = write_data_q;

  // retirement in arrival order at a fixed delay, so retirements are at least S cycles apart
  tag_t retire_tag_q;
  logic retire_ready;
  logic retire_due;
  logic retire;
  logic retire_enqueue;
  logic retire_malformed;

  assign retire_ready = rec_decided_q[retire_tag_q] && rec_mapped_q[retire_tag_q]
      && rec_ended_q[retire_tag_q] && rec_drained_q[retire_tag_q];
  assign retire_due = rec_busy_q[retire_tag_q] && rec_ended_q[retire_tag_q]
      && rec_wait_q[retire_tag_q] == '0;
  assign retire = retire_due && retire_ready;
  assign retire_malformed = !rec_header_ok_q[retire_tag_q] || rec_bad_q[retire_tag_q];
  assign retire_enqueue = rec_header_ok_q[retire_tag_q] && !rec_bad_q[retire_tag_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_busy_q <= '0;
      rec_header_ok_q <= '0;
      rec_decided_q <= '0;
      rec_admitted_q <= '0;
      rec_mapped_q <= '0;
      rec_ended_q <= '0;
      rec_drained_q <= '0;
      rec_bad_q <= '0;
      for (int record = 0; record < Records; record++) begin
        rec_class_q[record] <= '0;
        rec_ptr_q[record] <= '0;
        rec_bitmap_q[record] <= '0;
        rec_wait_q[record] <= '0;
      end
    end else begin
      for (int record = 0; record < Records; record++) begin
        if (rec_wait_q[record] != '0) rec_wait_q[record] <= rec_wait_q[record] - wait_t'(1);
      end

      // the last beat sets the wait to at least EndWait, the first beat to OpenWait
      if (beat_valid_q && beat_end_q && !beat_first_q && rec_wait_q[beat_tag_q] <= wait_t'(EndWait))
        rec_wait_q[beat_tag_q] <= wait_t'(EndWait);

      // open at the first beat, before any update of the same cycle
      if (beat_valid_q && beat_first_q) begin
        rec_busy_q[beat_tag_q] <= 1'b1;
        rec_header_ok_q[beat_tag_q] <= 1'b0;
        rec_decided_q[beat_tag_q] <= 1'b0;
        rec_admitted_q[beat_tag_q] <= 1'b0;
        rec_mapped_q[beat_tag_q] <= 1'b0;
        rec_ended_q[beat_tag_q] <= 1'b0;
        rec_drained_q[beat_tag_q] <= 1'b0;
        rec_bad_q[beat_tag_q] <= 1'b0;
        rec_wait_q[beat_tag_q] <= wait_t'(OpenWait);
      end

      if (beat_valid_q && beat_bad_q) rec_bad_q[beat_tag_q] <= 1'b1;
      if (beat_valid_q && beat_end_q) rec_ended_q[beat_tag_q] <= 1'b1;

      if (head_valid_q) begin
        rec_header_ok_q[head_tag_q] <= head_ok_q;
        rec_class_q[head_tag_q] <= head_class_q;
        rec_bitmap_q[head_tag_q] <= head_unicast_bitmap;
        rec_mapped_q[head_tag_q] <= !head_lookup;
        if (!head_ok_q) rec_decided_q[head_tag_q] <= 1'b1;
      end

      if (alloc_answer) begin
        rec_decided_q[alloc_tag_q[AllocLatency-1]] <= 1'b1;
        rec_admitted_q[alloc_tag_q[AllocLatency-1]] <= alloc.rsp_valid && alloc.rsp_ok;
        rec_ptr_q[alloc_tag_q[AllocLatency-1]] <= alloc.rsp_ptr;
      end

      if (lookup_answer) begin
        rec_mapped_q[lookup_tag_q] <= 1'b1;
        rec_bitmap_q[lookup_tag_q] <= lookup.rsp_bitmap[Index];
      end

      if (elastic_pop && head_entry.final_beat) rec_drained_q[head_entry.tag] <= 1'b1;

      if (retire) rec_busy_q[retire_tag_q] <= 1'b0;
    end
  end

  // Discard of an admitted cell found malformed. Its buffer cell goes back to
  // admission as soon as the cell has ended and its answer is known, so that
  // the next cell of the input is decided on counts without it. The end and
  // the answer each come once per record, and the later of the two sends it.
  // A record opened by the beat in the register still holds its previous
  // cell's flags, so an end on the first beat looks at the beat alone.
  logic answer_ok;
  tag_t answer_tag;
  logic end_now;
  logic end_bad;
  logic end_answered;
  logic end_admitted;
  logic answer_bad;
  logic discard_at_end;
  logic discard_at_answer;

  assign answer_ok = alloc_answer && alloc.rsp_valid && alloc.rsp_ok;
  assign answer_tag = alloc_tag_q[AllocLatency-1];
  assign end_now = beat_valid_q && beat_end_q;
  assign end_bad = (rec_bad_q[beat_tag_q] && !beat_first_q) || beat_bad_q;
  assign end_answered = answer_ok && answer_tag == beat_tag_q;
  assign end_admitted = (rec_admitted_q[beat_tag_q] && !beat_first_q) || end_answered;
  assign answer_bad = rec_bad_q[answer_tag];
  assign discard_at_end = end_now && end_bad && end_admitted;
  assign discard_at_answer = answer_ok && rec_ended_q[answer_tag] && answer_bad;

  logic   discard_valid_q;
  ptr_t   discard_ptr_q;
  class_t discard_class_q;

  always_ff @(posedge clk) begin
    if (!rst_n) discard_valid_q <= 1'b0;
    else discard_valid_q <= discard_at_end || discard_at_answer;
  end

  always_ff @(posedge clk) begin
    if (discard_at_end) begin
      discard_ptr_q   <= end_answered ? alloc.rsp_ptr : rec_ptr_q[beat_tag_q];
      discard_class_q <= rec_class_q[beat_tag_q];
    end else if (discard_at_answer) begin
      discard_ptr_q   <= alloc.rsp_ptr;
      discard_class_q <= rec_class_q[answer_tag];
    end
  end

  assign alloc.discard_valid = discard_valid_q;
  assign alloc.discard_ptr   = discard_ptr_q;
  assign alloc.discard_class = discard_class_q;

  // enqueue request and malformed count
  logic enq_valid_q;
  enq_kind_e enq_kind_q;
  ptr_t enq_ptr_q;
  class_t enq_class_q;
  port_mask_t enq_bitmap_q;
  logic malformed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_tag_q <= '0;
      enq_valid_q <= 1'b0;
      enq_kind_q <= EnqAdmit;
      enq_ptr_q <= '0;
      enq_class_q <= '0;
      enq_bitmap_q <= '0;
      malformed_q <= 1'b0;
    end else begin
      enq_valid_q <= retire && retire_enqueue;
      malformed_q <= retire && retire_malformed;
      if (retire) begin
        retire_tag_q <= retire_tag_q + tag_t'(1);
        enq_ptr_q <= rec_ptr_q[retire_tag_q];
        enq_class_q <= rec_class_q[retire_tag_q];
        enq_kind_q <= rec_admitted_q[retire_tag_q] ? EnqAdmit : EnqDrop;
        enq_bitmap_q <= rec_bitmap_q[retire_tag_q];
      end
    end
  end

  assign enq.valid = enq_valid_q;
  assign enq.kind = enq_kind_q;
  assign enq.ptr = enq_ptr_q;
  assign enq.cls = enq_class_q;
  assign enq.bitmap = enq_bitmap_q;
  assign stats.malformed[Index] = malformed_q;

endmodule
