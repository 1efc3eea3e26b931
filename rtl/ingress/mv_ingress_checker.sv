module mv_ingress_checker
  import mv_pkg::*;
#(
    parameter int Records = 4,
    parameter int OpenWait = 12,
    parameter int EndWait = 5,
    parameter int ElasticDepth = 6,
    parameter int ElasticWidth = 8
) (
    input logic clk,
    input logic rst_n,
    input phase_t phase,
    input logic sweep_done,
    input logic rx_tvalid,
    input logic rx_tready,
    input data_t rx_tdata,
    input keep_t rx_tkeep,
    input logic rx_tlast,
    input logic rx_tuser,
    input logic in_cell,
    input logic accept_first,
    input logic alloc_req,
    input logic alloc_rsp_valid,
    input logic alloc_rsp_ok,
    input ptr_t alloc_rsp_ptr,
    input logic discard_valid,
    input logic discard_at_end,
    input logic discard_at_answer,
    input logic [$clog2(Records)-1:0] answer_tag,
    input ptr_t rec_ptr[Records],
    input logic lookup_req,
    input logic lookup_wait,
    input logic lookup_rsp_valid,
    input logic elastic_push,
    input logic elastic_full,
    input logic write_en,
    input beat_t write_beat,
    input ptr_t write_ptr,
    input logic record_open,
    input logic record_busy,
    input logic retire_due,
    input logic retire_ready,
    input logic enq_valid,
    input logic malformed,
    /* verilator lint_off UNUSEDSIGNAL */
    // record state, read only in builds with an eight-cycle slot
    input logic [$clog2(SlotCycles)-1:0] start_hold,
    input logic overrun,
    input beat_t beat_index,
    input logic [$clog2(Records)-1:0] rx_tag,
    input logic beat_valid,
    input logic beat_first,
    input logic beat_push,
    input logic beat_final,
    input logic beat_end,
    input beat_t beat,
    input logic [$clog2(Records)-1:0] beat_tag,
    input logic head_valid,
    input logic [$clog2(Records)-1:0] head_tag,
    input logic [AllocLatency-1:0] alloc_wait,
    input logic [$clog2(Records)-1:0] alloc_tag[AllocLatency],
    input logic [$clog2(Records)-1:0] lookup_tag,
    input logic [Records-1:0] rec_busy,
    input logic [Records-1:0] rec_decided,
    input logic [Records-1:0] rec_admitted,
    input logic [Records-1:0] rec_mapped,
    input logic [Records-1:0] rec_ended,
    input logic [Records-1:0] rec_drained,
    input logic [Records-1:0] rec_bad,
    input logic [$clog2(OpenWait+1)-1:0] rec_wait[Records],
    input logic [$clog2(Records)-1:0] retire_tag,
    input logic [$clog2(ElasticDepth)-1:0] elastic_head,
    input logic [$clog2(ElasticDepth)-1:0] elastic_tail,
    input logic [$clog2(ElasticDepth+1)-1:0] elastic_level,
    input logic [ElasticWidth-1:0] elastic_slots[ElasticDepth]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Records discarded so far. The register takes the record that the
  // unit's discard output names, so a discard that never leaves the unit
  // or leaves twice shows against the record flags.
  logic [$clog2(Records)-1:0] discard_tag_q;
  logic [Records-1:0] discarded_q;
  logic [Records-1:0] discard_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_tag_q <= '0;
      discarded_q   <= '0;
    end else begin
      discard_tag_q <= discard_at_end ? beat_tag : answer_tag;
      if (record_open) discarded_q[beat_tag] <= 1'b0;
      if (discard_valid) discarded_q[discard_tag_q] <= 1'b1;
    end
  end

  // a record is discarded once it is admitted, malformed and ended, and only then
  always_comb begin
    for (int record = 0; record < Records; record++) begin
      discard_state[record] = (discarded_q[record]
          || (discard_valid && int'(discard_tag_q) == record))
          == (rec_admitted[record] && rec_bad[record] && rec_ended[record]);
    end
  end

  // immediate forms, also taken by the formal flow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_discard_once : assert (!discard_valid || !discarded_q[discard_tag_q]);
      a_discard_state : assert (&discard_state);
      a_elastic_room : assert (!(elastic_push && elastic_full));
      a_bank_free : assert (!write_en || phase != read_phase(int'(write_beat)));
      a_record_free : assert (!(record_open && record_busy));
      a_one_discard : assert (!(discard_at_end && discard_at_answer && beat_tag != answer_tag));
    end
  end

  // Record pipeline invariants for the eight-cycle slot of the small and formal
  // builds. With the formal harness's answer models they make a_ready_when_due
  // inductive, and the harness asserts each of them in immediate form.
  if (SlotCycles == 8) begin : g_records
    localparam int TagWidth = $clog2(Records);
    localparam int HoldWidth = $clog2(SlotCycles);
    localparam int IndexWidth = $clog2(ElasticDepth);
    localparam beat_t LastBeat = beat_t'(SlotCycles - 1);

    // start_hold of the current cell in each stage of its first beat
    localparam logic [HoldWidth-1:0] HoldOpen = HoldWidth'(SlotCycles - 1);
    localparam logic [HoldWidth-1:0] HoldHead = HoldWidth'(SlotCycles - 2);
    localparam int HoldDecided = SlotCycles - 3 - AllocLatency;

    // wait of the current record over start_hold, and the margin of the previous one
    localparam int OpenShift = OpenWait - (SlotCycles - 2);
    localparam int PreviousMargin = SlotCycles - OpenShift;
    localparam int LookupWait = OpenWait - GroupLookupMaxLatency;

    // a beat pushed into an empty buffer leaves within two cycles
    localparam int RefillFinish = 2;

    typedef logic [TagWidth-1:0] tag_t;

    tag_t current;
    tag_t previous;
    tag_t oldest;
    logic opening;
    logic pending_push;
    int   elapsed;

    assign current = rx_tag;
    assign previous = rx_tag - tag_t'(1);
    assign oldest = retire_tag;
    assign opening = beat_valid && beat_first;
    assign pending_push = beat_valid && beat_push;
    assign elapsed = SlotCycles - int'(start_hold);

    // elastic buffer entries, oldest first
    logic  entry_valid[ElasticDepth];
    logic  entry_final[ElasticDepth];
    tag_t  entry_tag  [ElasticDepth];
    beat_t entry_beat [ElasticDepth];
    logic  last_final;
    tag_t  last_tag;
    beat_t last_beat;

    always_comb begin
      logic [IndexWidth-1:0] index;
      for (int position = 0; position < ElasticDepth; position++) begin
        index = IndexWidth'((int'(elastic_head) + position) % ElasticDepth);
        entry_valid[position] = position < int'(elastic_level);
        entry_final[position] = elastic_slots[index][0];
        entry_tag[position] = elastic_slots[index][TagWidth:1];
        entry_beat[position] = elastic_slots[index][TagWidth+BeatWidth:TagWidth+1];
      end
      index = IndexWidth'((int'(elastic_head) + int'(elastic_level) + ElasticDepth - 1) % ElasticDepth);
      last_final = elastic_slots[index][0];
      last_tag = elastic_slots[index][TagWidth:1];
      last_beat = elastic_slots[index][TagWidth+BeatWidth:TagWidth+1];
    end

    // Drain schedule in cycles from now. The previous cell's beats leave
    // first, one per cycle. The current cell's beats then leave one per cycle
    // once it is decided, except for at most one cycle in which the head beat
    // meets its bank's read phase. An undecided cell is taken as admitted.
    int previous_count;
    int current_count;
    int queued;
    int previous_finish;
    int current_start;
    int current_finish;
    logic head_blocked;
    logic current_admitted;
    logic current_blocked;
    beat_t current_first_beat;
    phase_t start_phase;
    phase_t current_lag;

    always_comb begin
      previous_count = 0;
      current_count  = 0;
      for (int position = 0; position < ElasticDepth; position++) begin
        if (entry_valid[position] && entry_tag[position] == previous) previous_count++;
        if (entry_valid[position] && entry_tag[position] == current) current_count++;
      end
      queued = current_count + int'(pending_push);
      head_blocked = elastic_level != '0 && rec_admitted[entry_tag[0]]
          && phase - phase_t'(entry_beat[0]) == phase_t'(PhRead - 1);
      previous_finish = previous_count == 0 ? 0 : previous_count + int'(head_blocked);

      current_start = previous_finish;
      if (opening || !rec_decided[current]) begin
        if (int'(start_hold) - HoldDecided > current_start) begin
          current_start = int'(start_hold) - HoldDecided;
        end
      end
      if (current_count == 0 && current_start < 1) current_start = 1;

      current_first_beat = current_count == 0 ? beat : entry_beat[previous_count];
      current_admitted = opening || !rec_decided[current] || rec_admitted[current];
      start_phase = phase + phase_t'(current_start);
      current_blocked = current_admitted
          && start_phase - phase_t'(current_first_beat) == phase_t'(PhRead - 1);
      current_lag = start_phase + phase_t'(current_blocked) - phase_t'(current_first_beat);
      current_finish = current_start + int'(current_blocked) + queued - 1;
    end

    // receive stages and record window
    logic oldest_window;
    logic open_hold;
    logic beat_current;
    logic head_hold;
    logic head_current;
    logic head_undecided;
    logic alloc_stages;
    logic overrun_in_cell;
    logic in_cell_busy;
    logic previous_window;
    logic current_wait;
    logic current_wait_late;
    logic current_ended;
    logic busy_window;

    always_comb begin
      oldest_window = oldest == current || oldest == previous || oldest == current + tag_t'(1);
      open_hold = opening == (start_hold == HoldOpen);
      beat_current = !beat_valid || beat_tag == current;
      head_hold = head_valid == (start_hold == HoldHead);
      head_current = !head_valid || head_tag == current;
      head_undecided = start_hold != HoldHead || (!rec_decided[current] && !rec_admitted[current]);
      alloc_stages = 1'b1;
      for (int stage = 0; stage < AllocLatency; stage++) begin
        if (int'(start_hold) == SlotCycles - 3 - stage) begin
          if (alloc_tag[stage] != current) alloc_stages = 1'b0;
        end else if (alloc_wait[stage]) begin
          alloc_stages = 1'b0;
        end
      end
      overrun_in_cell = !overrun || in_cell;
      in_cell_busy = !in_cell || rec_busy[current] || opening;
      previous_window = !rec_busy[previous] || (int'(rec_wait[previous]) + PreviousMargin
          <= int'(start_hold) && rec_ended[previous]);
      current_wait = start_hold == '0 || opening || (rec_busy[current]
          && int'(rec_wait[current]) == int'(start_hold) + OpenShift);
      current_wait_late = start_hold != '0 || !rec_busy[current]
          || int'(rec_wait[current]) <= OpenShift;
      current_ended = !rec_busy[current]
          || rec_ended[current] == (!in_cell && !(beat_valid && beat_end));
      busy_window = rec_busy[current] == (oldest != current + tag_t'(1) && !opening)
          && rec_busy[previous] == (oldest == previous)
          && !rec_busy[current+tag_t'(1)] && !rec_busy[current+tag_t'(2)];
    end

    // decision, admission and group lookup of each record
    logic [Records-1:0] record_decided;
    logic [Records-1:0] record_admitted;
    logic [Records-1:0] record_mapped;
    logic lookup_record;

    always_comb begin
      for (int record = 0; record < Records; record++) begin
        record_decided[record] = !rec_busy[record] || rec_decided[record]
            || (tag_t'(record) == current && (start_hold == HoldHead
            || (start_hold == HoldHead - 1 && alloc_wait[0])
            || (start_hold == HoldHead - 2 && alloc_wait[AllocLatency-1])));
        record_admitted[record] = !rec_busy[record] || rec_decided[record] || !rec_admitted[record];
        record_mapped[record] = !rec_busy[record] || rec_mapped[record]
            || (tag_t'(record) == current && start_hold == HoldHead)
            || (lookup_wait && lookup_tag == tag_t'(record));
      end
      lookup_record = !lookup_wait || (rec_busy[lookup_tag] && !rec_mapped[lookup_tag]
          && int'(rec_wait[lookup_tag]) >= LookupWait);
    end

    // elastic buffer order against the receive stages and records
    logic elastic_pointers;
    logic beat_flags;
    logic unpushed_beat;
    logic overrun_late;
    logic beat_count;
    logic push_order;
    logic in_cell_last;
    logic previous_last;
    logic current_last;
    logic final_pending;
    logic drained_current;
    logic drained_previous;
    logic undrained_previous;
    logic undrained_current;
    logic [ElasticDepth-1:0] entry_owner;
    logic [ElasticDepth-1:0] entry_last_beat;
    logic [ElasticDepth-1:0] entry_order;

    always_comb begin
      elastic_pointers = int'(elastic_level) <= ElasticDepth
          && int'(elastic_head) < ElasticDepth && int'(elastic_tail) < ElasticDepth
          && int'(elastic_tail) == (int'(elastic_head) + int'(elastic_level)) % ElasticDepth;
      beat_flags = !beat_valid || (beat_final == (beat_end || beat == LastBeat)
          && (!beat_push || beat_first == (beat == '0)) && (!beat_first || beat_push));
      unpushed_beat = !beat_valid || beat_push || (start_hold == '0 && !beat_first
          && (overrun || (!in_cell && beat_end)));
      overrun_late = !overrun || start_hold == '0;
      beat_count = (!in_cell || overrun || beat_index != '0)
          && (!beat_valid || !in_cell || overrun || beat_index == beat + beat_t'(1));
      push_order = !pending_push || elastic_level == '0 || (last_final
          ? (opening && last_tag == previous)
          : (!beat_first && last_tag == current && beat == last_beat + beat_t'(1)));
      in_cell_last = !in_cell || overrun || beat_valid || elastic_level == '0
          || (last_tag == current && !last_final && last_beat == beat_index - beat_t'(1));
      previous_last = elastic_level == '0 || last_tag != previous || last_final;
      current_last = elastic_level == '0 || last_tag != current || last_final
          || (in_cell && !overrun) || (pending_push && beat_final);
      final_pending = !pending_push || !beat_final || beat_end || overrun;
      drained_current = !rec_busy[current] || !rec_drained[current]
          || (elastic_level == '0 && !pending_push && (!in_cell || overrun));
      drained_previous = !rec_busy[previous] || !rec_drained[previous]
          || elastic_level == '0 || entry_tag[0] == current;
      undrained_previous = !rec_busy[previous] || rec_drained[previous]
          || (elastic_level != '0 && entry_tag[0] == previous);
      undrained_current = !rec_busy[current] || rec_drained[current]
          || (in_cell && !overrun) || (pending_push && beat_final)
          || (elastic_level != '0 && last_tag == current && last_final);
      for (int position = 0; position < ElasticDepth; position++) begin
        entry_owner[position] = !entry_valid[position]
            || ((entry_tag[position] == current || entry_tag[position] == previous)
            && rec_busy[entry_tag[position]] && !rec_drained[entry_tag[position]]);
        entry_last_beat[position] = !entry_valid[position] || entry_final[position]
            || entry_beat[position] != LastBeat;
        entry_order[position] = 1'b1;
        if (position + 1 < ElasticDepth) begin
          if (entry_valid[position+1]) begin
            entry_order[position] = entry_final[position]
                ? (entry_tag[position+1] == entry_tag[position] + tag_t'(1)
                   && entry_beat[position+1] == '0)
                : (entry_tag[position+1] == entry_tag[position]
                   && entry_beat[position+1] == entry_beat[position] + beat_t'(1));
          end
        end
      end
    end

    // drain schedule against the record waits
    logic previous_drain;
    logic current_drain;
    logic early_count;
    logic early_drain;
    logic late_short_drain;
    logic tight_lag;
    logic ended_drain;

    always_comb begin
      previous_drain = !rec_busy[previous] || rec_drained[previous]
          || previous_finish <= int'(rec_wait[previous]);
      current_drain = !(rec_busy[current] || opening) || (rec_drained[current] && !opening)
          || queued == 0 || current_finish <= EndWait;
      early_count = start_hold == '0 || (beat_index != '0
          && int'(beat_index) + int'(!beat_valid) <= elapsed && queued <= int'(beat_index));

      // a cell that stalled since its first beat drains sooner, unless its queue ran empty
      early_drain = start_hold == '0 || queued == 0
          || current_finish + elapsed <= EndWait + int'(beat_index)
          || current_finish <= RefillFinish;
      late_short_drain = start_hold != '0 || !rec_busy[current] || rec_drained[current]
          || queued == 0 || (in_cell && overrun)
          || (!in_cell && (pending_push ? beat : last_beat) == LastBeat)
          || current_finish < EndWait;

      // with no cycle to spare, the beats leave in phases that the next cell's first beat can follow
      tight_lag = queued == 0 || current_finish != EndWait || current_lag != phase_t'(PhRead - 1);
      ended_drain = !rec_busy[current] || !rec_ended[current] || rec_drained[current]
          || current_finish + 1 <= int'(rec_wait[current]);
    end

`ifndef SYNTHESIS
    a_oldest_window :
    assert property (@(posedge clk) disable iff (!rst_n) oldest_window);
    a_open_hold :
    assert property (@(posedge clk) disable iff (!rst_n) open_hold);
    a_beat_current :
    assert property (@(posedge clk) disable iff (!rst_n) beat_current);
    a_head_hold :
    assert property (@(posedge clk) disable iff (!rst_n) head_hold);
    a_head_current :
    assert property (@(posedge clk) disable iff (!rst_n) head_current);
    a_head_undecided :
    assert property (@(posedge clk) disable iff (!rst_n) head_undecided);
    a_alloc_stages :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_stages);
    a_overrun_in_cell :
    assert property (@(posedge clk) disable iff (!rst_n) overrun_in_cell);
    a_in_cell_busy :
    assert property (@(posedge clk) disable iff (!rst_n) in_cell_busy);
    a_previous_window :
    assert property (@(posedge clk) disable iff (!rst_n) previous_window);
    a_current_wait :
    assert property (@(posedge clk) disable iff (!rst_n) current_wait);
    a_current_wait_late :
    assert property (@(posedge clk) disable iff (!rst_n) current_wait_late);
    a_current_ended :
    assert property (@(posedge clk) disable iff (!rst_n) current_ended);
    a_busy_window :
    assert property (@(posedge clk) disable iff (!rst_n) busy_window);
    a_record_decided :
    assert property (@(posedge clk) disable iff (!rst_n) &record_decided);
    a_record_admitted :
    assert property (@(posedge clk) disable iff (!rst_n) &record_admitted);
    a_record_mapped :
    assert property (@(posedge clk) disable iff (!rst_n) &record_mapped);
    a_lookup_record :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_record);
    a_elastic_pointers :
    assert property (@(posedge clk) disable iff (!rst_n) elastic_pointers);
    a_beat_flags :
    assert property (@(posedge clk) disable iff (!rst_n) beat_flags);
    a_unpushed_beat :
    assert property (@(posedge clk) disable iff (!rst_n) unpushed_beat);
    a_overrun_late :
    assert property (@(posedge clk) disable iff (!rst_n) overrun_late);
    a_beat_count :
    assert property (@(posedge clk) disable iff (!rst_n) beat_count);
    a_push_order :
    assert property (@(posedge clk) disable iff (!rst_n) push_order);
    a_in_cell_last :
    assert property (@(posedge clk) disable iff (!rst_n) in_cell_last);
    a_previous_last :
    assert property (@(posedge clk) disable iff (!rst_n) previous_last);
    a_current_last :
    assert property (@(posedge clk) disable iff (!rst_n) current_last);
    a_final_pending :
    assert property (@(posedge clk) disable iff (!rst_n) final_pending);
    a_drained_current :
    assert property (@(posedge clk) disable iff (!rst_n) drained_current);
    a_drained_previous :
    assert property (@(posedge clk) disable iff (!rst_n) drained_previous);
    a_undrained_previous :
    assert property (@(posedge clk) disable iff (!rst_n) undrained_previous);
    a_undrained_current :
    assert property (@(posedge clk) disable iff (!rst_n) undrained_current);
    a_entry_owner :
    assert property (@(posedge clk) disable iff (!rst_n) &entry_owner);
    a_entry_last_beat :
    assert property (@(posedge clk) disable iff (!rst_n) &entry_last_beat);
    a_entry_order :
    assert property (@(posedge clk) disable iff (!rst_n) &entry_order);
    a_previous_drain :
    assert property (@(posedge clk) disable iff (!rst_n) previous_drain);
    a_current_drain :
    assert property (@(posedge clk) disable iff (!rst_n) current_drain);
    a_early_count :
    assert property (@(posedge clk) disable iff (!rst_n) early_count);
    a_early_drain :
    assert property (@(posedge clk) disable iff (!rst_n) early_drain);
    a_late_short_drain :
    assert property (@(posedge clk) disable iff (!rst_n) late_short_drain);
    a_tight_lag :
    assert property (@(posedge clk) disable iff (!rst_n) tight_lag);
    a_ended_drain :
    assert property (@(posedge clk) disable iff (!rst_n) ended_drain);
`endif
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

  // discards come at least four cycles apart, also when the slot is four cycles
  a_discard_spacing :
  assert property (disable iff (!rst_n) discard_valid |=> !discard_valid [* 3]);

  // A pointer handed out again must find every beat of its previous cell
  // written. Admission holds a discarded pointer for SlotCycles + 2 cycles,
  // so the last write comes at least SlotCycles cycles before the answer.
  localparam int ReuseMargin = SlotCycles;

  longint cycle_q;
  longint last_write_q[CellsPerInput];
  logic answer_ok;
  logic [Records-1:0] holder_writing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= 0;
      foreach (last_write_q[p]) last_write_q[p] <= -longint'(ReuseMargin);
    end else begin
      cycle_q <= cycle_q + 1;
      if (write_en) last_write_q[write_ptr] <= cycle_q;
    end
  end

  assign answer_ok = alloc_rsp_valid && alloc_rsp_ok;

  always_comb begin
    for (int record = 0; record < Records; record++) begin
      holder_writing[record] = record != int'(answer_tag) && rec_busy[record]
          && rec_admitted[record] && !rec_drained[record] && rec_ptr[record] == alloc_rsp_ptr;
    end
  end

  a_reuse_after_writes :
  assert property (disable iff (!rst_n) answer_ok |-> holder_writing == '0
      && !(write_en && write_ptr == alloc_rsp_ptr)
      && cycle_q - last_write_q[alloc_rsp_ptr] >= longint'(ReuseMargin));

  // the last beat after the answer, the answer after the last beat, and both in one cycle
  logic end_answered;

  assign end_answered = answer_ok && answer_tag == beat_tag;

  c_discard_at_end :
  cover property (disable iff (!rst_n) discard_at_end && !end_answered);
  c_discard_at_answer :
  cover property (disable iff (!rst_n) discard_at_answer);
  c_discard_same_cycle :
  cover property (disable iff (!rst_n) discard_at_end && end_answered);

`endif

endmodule

bind mv_ingress mv_ingress_checker #(
    .Records     (Records),
    .OpenWait    (OpenWait),
    .EndWait     (EndWait),
    .ElasticDepth(ElasticDepth),
    .ElasticWidth($bits(elastic_t))
) u_ingress_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .phase            (slot.phase),
    .sweep_done       (sweep_done),
    .rx_tvalid        (rx_tvalid),
    .rx_tready        (rx_tready),
    .rx_tdata         (rx_tdata),
    .rx_tkeep         (rx_tkeep),
    .rx_tlast         (rx_tlast),
    .rx_tuser         (rx_tuser),
    .in_cell          (in_cell_q),
    .accept_first     (accept_first),
    .alloc_req        (alloc.req),
    .alloc_rsp_valid  (alloc.rsp_valid),
    .alloc_rsp_ok     (alloc.rsp_ok),
    .alloc_rsp_ptr    (alloc.rsp_ptr),
    .discard_valid    (alloc.discard_valid),
    .discard_at_end   (discard_at_end),
    .discard_at_answer(discard_at_answer),
    .answer_tag       (answer_tag),
    .rec_ptr          (rec_ptr_q),
    .lookup_req       (lookup.req[Index]),
    .lookup_wait      (lookup_wait_q),
    .lookup_rsp_valid (lookup.rsp_valid[Index]),
    .elastic_push     (elastic_push),
    .elastic_full     (elastic_full),
    .write_en         (cbuf.wr_en),
    .write_beat       (cbuf.wr_beat),
    .write_ptr        (cbuf.wr_ptr),
    .record_open      (beat_valid_q && beat_first_q),
    .record_busy      (rec_busy_q[beat_tag_q]),
    .retire_due       (retire_due),
    .retire_ready     (retire_ready),
    .enq_valid        (enq.valid),
    .malformed        (stats.malformed[Index]),
    .start_hold       (start_hold_q),
    .overrun          (overrun_q),
    .beat_index       (beat_index_q),
    .rx_tag           (rx_tag_q),
    .beat_valid       (beat_valid_q),
    .beat_first       (beat_first_q),
    .beat_push        (beat_push_q),
    .beat_final       (beat_final_q),
    .beat_end         (beat_end_q),
    .beat             (beat_q),
    .beat_tag         (beat_tag_q),
    .head_valid       (head_valid_q),
    .head_tag         (head_tag_q),
    .alloc_wait       (alloc_wait_q),
    .alloc_tag        (alloc_tag_q),
    .lookup_tag       (lookup_tag_q),
    .rec_busy         (rec_busy_q),
    .rec_decided      (rec_decided_q),
    .rec_admitted     (rec_admitted_q),
    .rec_mapped       (rec_mapped_q),
    .rec_ended        (rec_ended_q),
    .rec_drained      (rec_drained_q),
    .rec_bad          (rec_bad_q),
    .rec_wait         (rec_wait_q),
    .retire_tag       (retire_tag_q),
    .elastic_head     (u_elastic.head_q),
    .elastic_tail     (u_elastic.tail_q),
    .elastic_level    (u_elastic.level_q),
    .elastic_slots    (u_elastic.slots)
);
