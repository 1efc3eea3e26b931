module tb_egress;
  import mv_pkg::*;

  localparam int Index = NumPorts - 1;
  localparam int Rounds = 40;
  localparam int StreamCells = 3000;
  localparam int FlushRuns = 20;
  localparam int MarkRounds = 16;
  localparam int FlushSettleCycles = FlushSettleSlots * SlotCycles;
  localparam int Seed = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_cell_stream_if cells ();
  mv_credit_if credit ();
  mv_stats_if stats ();
  mv_flush_if flush ();

  logic  tx_tvalid;
  logic  tx_tready;
  data_t tx_tdata;
  keep_t tx_tkeep;
  logic  tx_tlast;

  mv_egress #(
      .Index(Index)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot.unit),
      .cfg      (cfg.unit),
      .cells    (cells.egress),
      .credit   (credit.egress),
      .stats    (stats.egress),
      .flush    (flush.egress),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tdata (tx_tdata),
      .tx_tkeep (tx_tkeep),
      .tx_tlast (tx_tlast)
  );

  assign slot.slot_start = 1'b0;
  assign slot.phase = '0;
  assign slot.slot_count = '0;

  // cells under test, the id is in payload bytes 16 to 19 of beat 0 and bytes 0 to 3 of beat 1
  typedef struct {
    int id;
    int cls;
    int len;
    bit input_mark;
    data_t beats[SlotCycles];
  } cell_t;

  cell_t sent_cells[$];
  int errors = 0;
  bit done = 1'b0;

  // Reference header check, bit by bit over bytes 0 to 13. These helpers are kept out of line,
  // because Verilator otherwise copies them into every caller, which slows the build by a minute.
  function automatic logic [15:0] check_of(data_t beat);
    /*verilator no_inline_task*/
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int k = 0; k < 14; k++) begin
      for (int b = 7; b >= 0; b--) begin
        logic top;
        top = crc[15] ^ beat[8*k+b];
        crc = crc << 1;
        if (top) crc ^= 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic data_t with_check(data_t beat);
    /*verilator no_inline_task*/
    logic [15:0] crc;
    crc = check_of(beat);
    beat[8*14+:8] = crc[15:8];
    beat[8*15+:8] = crc[7:0];
    return beat;
  endfunction

  // ECT, CE and the input-side mark are drawn with the rest of the header
  int input_mark_percent = 0;

  function automatic cell_t make_cell(int id, int cls, int len);
    cell_t   entry;
    header_t header;
    entry.id  = id;
    entry.cls = cls;
    entry.len = len;
    for (int b = 0; b < SlotCycles; b++) begin
      for (int w = 0; w < DataWidth / 32; w++) entry.beats[b][32*w+:32] = $urandom;
    end
    header = header_t'(entry.beats[0][HeaderWidth-1:0]);
    header.cls = class_t'(cls);
    header.payload_len = 8'(len);
    entry.beats[0][HeaderWidth-1:0] = header;
    entry.beats[0] = with_check(entry.beats[0]);
    entry.beats[0][159:128] = id;
    entry.beats[1][31:0] = id;
    entry.input_mark = $urandom_range(0, 99) < input_mark_percent;
    return entry;
  endfunction

  function automatic cell_t with_flags(cell_t entry, bit ect, bit ce, bit input_mark);
    /*verilator no_inline_task*/
    entry.beats[0][4] = ect;
    entry.beats[0][5] = ce;
    entry.beats[0] = with_check(entry.beats[0]);
    entry.input_mark = input_mark;
    return entry;
  endfunction

  // reference scheduler: strict priority between tiers, deficit round robin within a tier
  int tier_cfg[NumClasses];
  int quantum_cfg[NumClasses];
  int model_deficit[NumClasses];
  bit model_open[NumClasses];
  int model_last[NumClasses];
  cell_t model_queue[NumClasses][$];

  function automatic void model_reset();
    for (int c = 0; c < NumClasses; c++) begin
      model_deficit[c] = 0;
      model_open[c] = 0;
      model_last[c] = NumClasses - 1;
      model_queue[c].delete();
    end
  endfunction

  function automatic int model_take(int c, int tier);
    model_deficit[c] -= model_queue[c][0].len;
    void'(model_queue[c].pop_front());
    if (model_queue[c].size() == 0) begin
      model_deficit[c] = 0;
      model_open[tier] = 0;
    end
    return c;
  endfunction

  function automatic int model_pick();
    forever begin
      int top;
      int current;
      int next;
      top = -1;
      for (int c = 0; c < NumClasses; c++) begin
        if (model_queue[c].size() != 0 && tier_cfg[c] > top) top = tier_cfg[c];
      end
      if (top < 0) return -1;
      current = model_last[top];
      if (model_open[top] && model_queue[current].size() != 0 && tier_cfg[current] == top
          && model_queue[current][0].len <= model_deficit[current])
        return model_take(current, top);
      next = -1;
      for (int k = 1; k <= NumClasses; k++) begin
        int c;
        c = (current + k) % NumClasses;
        if (next < 0 && model_queue[c].size() != 0 && tier_cfg[c] == top) next = c;
      end
      model_last[top] = next;
      model_deficit[next] += quantum_cfg[next];
      if (model_queue[next][0].len <= model_deficit[next]) begin
        model_open[top] = 1;
        return model_take(next, top);
      end
      model_open[top] = 0;
    end
  endfunction

  int egress_mark_cfg = 0;

  task automatic apply_cfg();
    cfg_t active;
    active = '0;
    active.out_enable = '1;
    for (int c = 0; c < NumClasses; c++) begin
      active.class_tier[c]  = tier_t'(tier_cfg[c]);
      active.drr_quantum[c] = QuantumWidth'(quantum_cfg[c]);
    end
    active.egress_mark = EgressMarkWidth'(egress_mark_cfg);
    cfg.active = active;
  endtask

  // arrivals, at most one cell per slot, limited by the credits
  int outstanding = 0;
  int credits = 0;

  initial begin
    cells.valid = '0;
    cells.first = '0;
    cells.last  = '0;
    cells.mark  = '0;
    for (int p = 0; p < NumPorts; p++) cells.data[p] = '0;
  end

  cell_t cell_by_id[int];

  task automatic send_cell(cell_t entry);
    while (outstanding >= EgressCells) @(negedge clk);
    outstanding++;
    sent_cells.push_back(entry);
    cell_by_id[entry.id] = entry;
    for (int b = 0; b < SlotCycles; b++) begin
      cells.valid[Index] = 1'b1;
      cells.first[Index] = (b == 0);
      cells.last[Index]  = (b == SlotCycles - 1);
      cells.mark[Index]  = (b == 0) && entry.input_mark;
      cells.data[Index]  = entry.beats[b];
      @(negedge clk);
    end
    cells.valid[Index] = 1'b0;
    cells.first[Index] = 1'b0;
    cells.last[Index]  = 1'b0;
    cells.mark[Index]  = 1'b0;
  endtask

  // Reference of the output-side mark. A cell is held from the cycle after its last beat arrives
  // until its last beat is accepted. Nothing is presented during a flush and every cell but the
  // presented one is gone at its end, so the model drops them in any flushing cycle.
  int held_class[NumClasses];
  int held_id[int];
  int arriving_id = -1;
  int presenting_id = -1;
  bit crowded_before[NumClasses];
  bit crowded_at_tail[NumClasses];
  bit tail_shown = 1'b0;
  int above_before[NumClasses];
  int total_before = 0;
  int egress_mark_cfg_before = 0;
  bit rewrite_by_id[int];
  bit marked_by_served[$];
  longint stall_cycle = -10;
  longint first_beat_cycle[int];
  longint shortest_wait = 1 << 30;

  // mark coverage, counted over copies with ECT set and CE clear unless named otherwise
  int mark_below = 0;
  int mark_at = 0;
  int mark_tier_excluded = 0;
  int mark_input = 0;
  int mark_refreshed = 0;
  int mark_after_stall = 0;
  int mark_ce_kept = 0;
  int mark_ect_clear = 0;
  int mark_total = 0;

  function automatic void held_recount();
    foreach (held_class[c]) held_class[c] = 0;
    foreach (held_id[id]) held_class[held_id[id]]++;
  endfunction

  function automatic void check_presented(data_t beat, bit after_stall);
    int id;
    cell_t entry;
    header_t arrived;
    bit markable;
    bit rewrite;
    data_t expected;
    id = int'(beat[159:128]);
    if (!cell_by_id.exists(id)) begin
      $display("ERROR: presented cell %0d unknown", id);
      errors++;
      return;
    end
    entry = cell_by_id[id];
    arrived = header_t'(entry.beats[0][HeaderWidth-1:0]);
    markable = arrived.ect && !arrived.ce;
    rewrite = markable && (entry.input_mark || crowded_before[entry.cls]);
    rewrite_by_id[id] = rewrite;
    expected = entry.beats[0];
    if (rewrite) begin
      expected[5] = 1'b1;
      expected = with_check(expected);
    end
    if (beat !== expected) begin
      $display(
          "ERROR: cell %0d class %0d ect %0b ce %0b input mark %0b, %0d held at or above: beat 0 wrong, rewrite %0b expected",
          id, entry.cls, arrived.ect, arrived.ce, entry.input_mark, above_before[entry.cls],
          rewrite);
      errors++;
    end
    if ({beat[8*14+:8], beat[8*15+:8]} != check_of(beat)) begin
      $display("ERROR: cell %0d leaves with a wrong header check", id);
      errors++;
    end
    mark_total += int'(rewrite);
    if (egress_mark_cfg_before != 0 && !entry.input_mark) begin
      if (markable && above_before[entry.cls] == egress_mark_cfg_before - 1) mark_below++;
      if (markable && above_before[entry.cls] == egress_mark_cfg_before) mark_at++;
      if (markable && above_before[entry.cls] < egress_mark_cfg_before &&
          total_before >= egress_mark_cfg_before)
        mark_tier_excluded++;
      if (markable && after_stall) mark_after_stall++;
      if (markable && ended_cycle.size() != 0 && ended_cycle[$] == cycle - 1 &&
          crowded_at_tail[entry.cls] != crowded_before[entry.cls])
        mark_refreshed++;
    end
    if (markable && entry.input_mark && !crowded_before[entry.cls]) mark_input++;
    if (arrived.ce && (entry.input_mark || crowded_before[entry.cls])) mark_ce_kept++;
    if (!arrived.ect && (entry.input_mark || crowded_before[entry.cls])) mark_ect_clear++;
  endfunction

  // transmit monitor
  data_t rx_beats[SlotCycles];
  int rx_beat = 0;
  cell_t received[$];
  int received_class[$];
  int served_class[$];
  logic hold_q = 1'b0;
  data_t hold_data;
  logic hold_last;
  longint beat_cycle[$];
  longint cycle = 0;
  int discards[NumClasses];
  int discard_total = 0;
  logic presented = 1'b0;
  data_t presented_beat0;
  longint presented_cycle[$];
  longint ended_cycle[$];
  longint arrival_cycle = 0;

  always @(posedge clk) begin
    bit crowded_now[NumClasses];
    int above_now  [NumClasses];
    int total_now;
    cycle++;
    if (rst_n) begin
      total_now = 0;
      foreach (held_class[k]) total_now += held_class[k];
      for (int c = 0; c < NumClasses; c++) begin
        above_now[c] = 0;
        for (int k = 0; k < NumClasses; k++) begin
          if (cfg.active.class_tier[k] >= cfg.active.class_tier[c]) above_now[c] += held_class[k];
        end
        crowded_now[c] = cfg.active.egress_mark != 0 && above_now[c] >= int'(cfg.active.egress_mark);
      end
      if (hold_q && !(tx_tvalid && tx_tdata == hold_data && tx_tlast == hold_last)) begin
        $display("ERROR: transmit beat changed under backpressure at cycle %0d", cycle);
        errors++;
      end
      if (tx_tvalid && tx_tkeep != '1) begin
        $display("ERROR: tkeep not all ones");
        errors++;
      end
      hold_q <= tx_tvalid && !tx_tready;
      hold_data <= tx_tdata;
      hold_last <= tx_tlast;
      // a cell is presented from the first sampled tx_tvalid of its first beat to its last beat
      if (tx_tvalid && rx_beat == 0 && !presented) begin
        presented = 1'b1;
        presented_beat0 = tx_tdata;
        presented_cycle.push_back(cycle);
        check_presented(tx_tdata, stall_cycle == cycle - 2);
        presenting_id = int'(tx_tdata[159:128]);
        if (first_beat_cycle.exists(
                presenting_id
            ) && cycle - first_beat_cycle[presenting_id] < shortest_wait)
          shortest_wait = cycle - first_beat_cycle[presenting_id];
      end
      if (cells.valid[Index] && cells.last[Index]) arrival_cycle = cycle;
      if (tx_tvalid && tx_tready && tx_tlast) begin
        presented = 1'b0;
        ended_cycle.push_back(cycle);
      end
      if (tx_tvalid && !tx_tready) stall_cycle = cycle;

      // held cells after this cycle
      if (cells.valid[Index] && cells.first[Index]) begin
        arriving_id = int'(cells.data[Index][159:128]);
        first_beat_cycle[arriving_id] = cycle;
      end
      if (cells.valid[Index] && cells.last[Index] && !flush.flushing[Index]) begin
        held_id[arriving_id] = cell_by_id[arriving_id].cls;
        held_class[cell_by_id[arriving_id].cls]++;
      end
      if (tx_tvalid && tx_tready && tx_tlast && held_id.exists(presenting_id)) begin
        held_class[held_id[presenting_id]]--;
        held_id.delete(presenting_id);
        presenting_id = -1;
      end
      if (flush.flushing[Index]) begin
        int kept_class;
        kept_class = held_id.exists(presenting_id) ? held_id[presenting_id] : -1;
        held_id.delete();
        if (kept_class >= 0) held_id[presenting_id] = kept_class;
        held_recount();
      end
      // the decision as the last beat ahead is first shown, while the next first beat waits
      if (tx_tvalid && tx_tlast && !tail_shown) crowded_at_tail = crowded_now;
      tail_shown = tx_tvalid && tx_tlast && !tx_tready;
      crowded_before = crowded_now;
      above_before = above_now;
      total_before = total_now;
      egress_mark_cfg_before = int'(cfg.active.egress_mark);
      if (stats.discarded[Index]) begin
        discards[stats.discard_class[Index]]++;
        discard_total++;
        if (!flush.flushing[Index] && !flush.egress_busy[Index]) begin
          $display("ERROR: discard outside a flush");
          errors++;
        end
      end
      if (tx_tvalid && tx_tready) begin
        cell_t entry;
        rx_beats[rx_beat] = tx_tdata;
        beat_cycle.push_back(cycle);
        if (tx_tlast != (rx_beat == SlotCycles - 1)) begin
          $display("ERROR: tlast on beat %0d", rx_beat);
          errors++;
        end
        if (rx_beat == SlotCycles - 1) begin
          entry.beats = rx_beats;
          entry.id = int'(rx_beats[1][31:0]);
          entry.cls = int'(rx_beats[0][2:0]);
          received.push_back(entry);
          rx_beat = 0;
        end else begin
          rx_beat++;
        end
      end
      if (credit.credit_return[Index]) begin
        credits++;
        outstanding--;
      end
      if (stats.served[Index]) begin
        served_class.push_back(int'(stats.out_class[Index]));
        marked_by_served.push_back(stats.marked[Index]);
      end
      if (stats.marked[Index] &&
          (!stats.served[Index] || stats.mark_class[Index] != stats.out_class[Index])) begin
        $display("ERROR: marked report without its service report or with another class");
        errors++;
      end
      if (stats.marked != port_mask_t'(stats.marked[Index]) << Index) begin
        $display("ERROR: marked report on another output");
        errors++;
      end
      if (credit.credit_return != port_mask_t'(credit.credit_return[Index]) << Index) begin
        $display("ERROR: credit on another output");
        errors++;
      end
    end
  end

  // a copy rewritten at presentation leaves with CE set and its check recomputed
  function automatic void check_cell(cell_t got, cell_t want, string what);
    if (rewrite_by_id.exists(want.id) && rewrite_by_id[want.id]) begin
      want.beats[0][5] = 1'b1;
      want.beats[0] = with_check(want.beats[0]);
    end
    if (got.id != want.id) begin
      $display("ERROR: %s: cell %0d sent, cell %0d expected", what, got.id, want.id);
      errors++;
    end else begin
      for (int b = 0; b < SlotCycles; b++) begin
        if (got.beats[b] !== want.beats[b]) begin
          $display("ERROR: %s: cell %0d beat %0d corrupted", what, got.id, b);
          errors++;
        end
      end
    end
  endfunction

  task automatic random_cfg(int style);
    for (int c = 0; c < NumClasses; c++) begin
      unique case (style)
        0: tier_cfg[c] = 0;
        1: tier_cfg[c] = c;
        2: tier_cfg[c] = $urandom_range(0, 2);
        default: tier_cfg[c] = $urandom_range(0, 7);
      endcase
      quantum_cfg[c] = ($urandom_range(0, 3) == 0) ? $urandom_range(16, 239) :
          $urandom_range(240, 700);
    end
    egress_mark_cfg = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, EgressCells + 1);
  endtask

  int next_id = 0;

  // ordered rounds: cells are loaded with the port stalled, then drained
  task automatic run_round(int round);
    int count;
    bit full_rate;
    cell_t batch[$];
    int expected[$];
    int first_rx;
    int class_weight;

    random_cfg(round % 4);
    // quanta of a few bytes make every pick wait for many rounds of deficit
    if (round % 5 == 4) begin
      for (int c = 0; c < NumClasses; c++) quantum_cfg[c] = $urandom_range(1, 3);
    end
    full_rate = (round % 3 == 0);
    if (full_rate) begin
      for (int c = 0; c < NumClasses; c++) quantum_cfg[c] = $urandom_range(240, 1000);
    end
    apply_cfg();
    tx_tready = 1'b0;
    count = $urandom_range(1, EgressCells);
    class_weight = $urandom_range(1, 7);
    // the first cell fits its quantum, so it is chosen as soon as it is stored
    for (int k = 0; k < count; k++) begin
      int cls;
      int longest;
      cls = $urandom_range(0, class_weight);
      longest = (k == 0 && quantum_cfg[cls] < PayloadMaxBytes) ? quantum_cfg[cls] : PayloadMaxBytes;
      batch.push_back(make_cell(next_id++, cls, $urandom_range(1, longest)));
    end

    // the first cell is chosen alone, every later one from all cells held once the port starts
    for (int k = 0; k < count; k++) begin
      model_queue[batch[k].cls].push_back(batch[k]);
      if (k == 0) expected.push_back(model_pick());
    end
    while (expected.size() < count) expected.push_back(model_pick());

    // the first cell is charged when it is presented, so the rest wait for that
    first_rx = received.size();
    send_cell(batch[0]);
    while (!presented) @(negedge clk);
    for (int k = 1; k < count; k++) send_cell(batch[k]);
    repeat (20) @(negedge clk);

    if (full_rate) begin
      tx_tready = 1'b1;
      while (received.size() < first_rx + count) @(negedge clk);
    end else begin
      while (received.size() < first_rx + count) begin
        tx_tready = ($urandom_range(0, 2) != 0);
        @(negedge clk);
      end
      tx_tready = 1'b0;
    end
    repeat (4) @(negedge clk);

    // compare order and content against the reference
    begin
      int position;
      int ids[$];
      position = 0;
      for (int k = 0; k < count; k++) ids.push_back(-1);
      for (int k = 0; k < count; k++) begin
        int want_class;
        cell_t want;
        want_class = expected[k];
        position   = 0;
        for (int j = 0; j < count; j++) begin
          if (batch[j].cls == want_class && ids[j] < 0 && position == 0) begin
            ids[j] = k;
            want = batch[j];
            position = 1;
          end
        end
        check_cell(received[first_rx+k], want, $sformatf("round %0d position %0d", round, k));
      end
    end

    if (full_rate) begin
      int first_beat;
      first_beat = beat_cycle.size() - count * SlotCycles;
      for (int k = first_beat + 1; k < beat_cycle.size(); k++) begin
        if (beat_cycle[k] != beat_cycle[k-1] + 1) begin
          $display("ERROR: round %0d: gap of %0d cycles on a ready port", round,
                   beat_cycle[k] - beat_cycle[k-1] - 1);
          errors++;
          break;
        end
      end
    end
  endtask

  // output flush: a cell presented on the stalled port is sent whole after the flush, every other
  // cell held or arriving is discarded with its credit, and the deficits restart at zero
  int flush_presented_runs = 0;
  int flush_idle_runs = 0;
  int flush_arrival_drops = 0;

  task automatic run_flush(int run);
    int variant;
    int count;
    int first_rx;
    int sent_before;
    int credits_before;
    int discards_before;
    int wait_cycles;
    logic was_presented;
    data_t beat0;
    cell_t by_id[int];
    cell_t batch[$];

    variant = run % 5;
    random_cfg(0);
    for (int c = 0; c < NumClasses; c++) quantum_cfg[c] = $urandom_range(1, 300);
    apply_cfg();
    tx_tready = 1'b0;
    count = $urandom_range(3, EgressCells / 2);
    for (int k = 0; k < count; k++) begin
      batch.push_back(make_cell(next_id++, $urandom_range(0, 7), $urandom_range(1, PayloadMaxBytes)
                      ));
      by_id[batch[k].id] = batch[k];
    end
    first_rx = received.size();
    credits_before = credits;
    discards_before = discard_total;
    // variant 3 starts the flush while the first cell is still arriving, variant 4 in the cycle
    // its first beat reaches the port, so in both nothing has been presented
    if (variant == 3) begin
      fork
        foreach (batch[k]) send_cell(batch[k]);
      join_none
      repeat ($urandom_range(0, SlotCycles - 2)) @(negedge clk);
    end else if (variant == 4) begin
      fork
        foreach (batch[k]) send_cell(batch[k]);
      join_none
      while (!tx_tvalid) @(negedge clk);
    end else begin
      foreach (batch[k]) send_cell(batch[k]);
      repeat (8) @(negedge clk);
    end

    // variant 0 stops the port inside a cell, variant 1 before any beat, variant 2 runs it at random
    if (variant == 0) begin
      int stop_beat;
      stop_beat = $urandom_range(1, SlotCycles - 1);
      tx_tready = 1'b1;
      while (!(received.size() >= first_rx + $urandom_range(
          0, count / 2
      ) && rx_beat == stop_beat))
      @(negedge clk);
      tx_tready = 1'b0;
    end else if (variant == 2) begin
      repeat ($urandom_range(
          0, 6 * SlotCycles
      )) begin
        tx_tready = ($urandom_range(0, 1) == 0);
        @(negedge clk);
      end
    end
    if (variant < 3) @(negedge clk);

    // start the flush, a cell arrives during it
    was_presented = presented;
    beat0 = presented_beat0;
    sent_before = received.size();
    flush.flushing[Index] = 1'b1;
    @(negedge clk);
    if (!flush.egress_busy[Index] && received.size() + 1 < first_rx + count) begin
      $display("ERROR: flush %0d: egress_busy low with cells held", run);
      errors++;
    end
    if (variant >= 3) wait fork;
    if (variant != 1) begin
      cell_t late;
      late = make_cell(next_id++, $urandom_range(0, 7), $urandom_range(1, PayloadMaxBytes));
      by_id[late.id] = late;
      send_cell(late);
      flush_arrival_drops++;
    end

    // completion waits for nothing but the presented cell, whatever tready does
    wait_cycles = 0;
    while (flush.egress_busy[Index] || wait_cycles < FlushSettleCycles) begin
      if (variant == 2) tx_tready = ($urandom_range(0, 1) == 0);
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 4 * EgressCells + 16 * SlotCycles) begin
        $display("ERROR: flush %0d: egress still busy after %0d cycles", run, wait_cycles);
        errors++;
        break;
      end
    end
    tx_tready = 1'b0;
    repeat (2) @(negedge clk);
    if (received.size() > sent_before + (was_presented ? 1 : 0)) begin
      $display("ERROR: flush %0d: %0d cells sent during the flush", run,
               received.size() - sent_before);
      errors++;
    end
    if (outstanding != ((presented && received.size() == sent_before) ? 1 : 0)) begin
      $display("ERROR: flush %0d: %0d credits missing after the flush", run, outstanding);
      errors++;
    end
    flush.flushing[Index] = 1'b0;

    // the port stays stalled after the output returns to service
    repeat ($urandom_range(
        SlotCycles, 40 * SlotCycles
    )) begin
      if (flush.egress_busy[Index]) begin
        $display("ERROR: flush %0d: egress_busy with only the presented cell held", run);
        errors++;
        break;
      end
      @(negedge clk);
    end
    tx_tready = 1'b1;
    repeat (4 * SlotCycles) @(negedge clk);

    // the presented cell, and nothing else, leaves whole
    if (was_presented && received.size() == sent_before) begin
      $display("ERROR: flush %0d: the presented cell was not sent", run);
      errors++;
    end
    for (int k = first_rx; k < received.size(); k++) begin
      if (!by_id.exists(received[k].id)) begin
        $display("ERROR: flush %0d: unknown or repeated cell %0d", run, received[k].id);
        errors++;
      end else begin
        check_cell(received[k], by_id[received[k].id], $sformatf("flush %0d", run));
        by_id.delete(received[k].id);
      end
    end
    if (received.size() > sent_before && was_presented &&
        received[sent_before].beats[0] !== beat0) begin
      $display("ERROR: flush %0d: the cell sent is not the presented one", run);
      errors++;
    end
    if (discard_total - discards_before != by_id.size()) begin
      $display("ERROR: flush %0d: %0d discards, %0d cells not sent", run,
               discard_total - discards_before, by_id.size());
      errors++;
    end
    if (credits - credits_before != received.size() - first_rx + by_id.size()) begin
      $display("ERROR: flush %0d: %0d credits for %0d cells", run, credits - credits_before,
               received.size() - first_rx + by_id.size());
      errors++;
    end
    if (was_presented) flush_presented_runs++;
    else flush_idle_runs++;

    // the next cells start from zero deficits
    model_reset();
    run_round(run);
  endtask

  // reset tiers, full quanta, an empty model and a stalled port
  task automatic stall_at_reset_tiers();
    for (int c = 0; c < NumClasses; c++) begin
      tier_cfg[c] = c;
      quantum_cfg[c] = 256;
    end
    apply_cfg();
    model_reset();
    tx_tready = 1'b0;
  endtask

  // stalled port at the reset tiers: a class 0 cell is presented, then more class 0 cells and some
  // class 7 cells are stored, and only the presented one leaves ahead of the class 7 cells
  task automatic run_tier_stall(int low_cells, int high_cells);
    cell_t batch[$];
    int expected[$];
    int first_rx;
    int count;

    stall_at_reset_tiers();
    first_rx = received.size();
    count = low_cells + high_cells;
    for (int k = 0; k < low_cells; k++) batch.push_back(make_cell(next_id++, 0, PayloadMaxBytes));
    for (int k = 0; k < high_cells; k++) batch.push_back(make_cell(next_id++, 7, PayloadMaxBytes));

    model_queue[0].push_back(batch[0]);
    expected.push_back(model_pick());
    send_cell(batch[0]);
    while (!presented) @(negedge clk);
    repeat (4 * SlotCycles) @(negedge clk);
    for (int k = 1; k < count; k++) begin
      model_queue[batch[k].cls].push_back(batch[k]);
      send_cell(batch[k]);
      if (k < low_cells) repeat (4 * SlotCycles) @(negedge clk);
    end
    while (expected.size() < count) expected.push_back(model_pick());
    repeat (20 * SlotCycles) @(negedge clk);

    tx_tready = 1'b1;
    while (received.size() < first_rx + count) @(negedge clk);
    tx_tready = 1'b0;
    repeat (4) @(negedge clk);

    for (int k = 0; k < count; k++) begin
      int taken[$];
      taken = batch.find_first_index(x) with (x.cls == expected[k]);
      check_cell(received[first_rx+k], batch[taken[0]], $sformatf(
                 "tier stall %0d low, position %0d", low_cells, k));
      batch.delete(taken[0]);
    end
  endtask

  // a class 7 cell stored while the port restarts behind a presented class 0 cell, at every
  // offset around the presentation of the class 0 cell queued behind it
  localparam int TierLeadCycles = 3;
  int tier_race_early = 0;
  int tier_race_late = 0;

  task automatic run_tier_race(int offset);
    cell_t low_first;
    cell_t low_next;
    cell_t high;
    int first_rx;
    int first_presented;
    longint high_arrival;
    longint low_presented;
    int high_position;

    stall_at_reset_tiers();
    low_first = make_cell(next_id++, 0, PayloadMaxBytes);
    low_next = make_cell(next_id++, 0, PayloadMaxBytes);
    high = make_cell(next_id++, 7, PayloadMaxBytes);
    first_rx = received.size();
    first_presented = presented_cycle.size();
    send_cell(low_first);
    while (!presented) @(negedge clk);
    send_cell(low_next);
    repeat (4 * SlotCycles) @(negedge clk);

    fork
      begin
        repeat (offset) @(negedge clk);
        send_cell(high);
        high_arrival = arrival_cycle;
      end
      begin
        repeat (2 * SlotCycles) @(negedge clk);
        tx_tready = 1'b1;
      end
    join
    while (received.size() < first_rx + 3) @(negedge clk);
    tx_tready = 1'b0;
    repeat (4) @(negedge clk);

    high_position = -1;
    for (int k = 1; k < 3; k++) if (received[first_rx+k].id == high.id) high_position = k;
    low_presented = presented_cycle[first_presented+(high_position==1?2 : 1)];
    if (received[first_rx].id != low_first.id || high_position < 0) begin
      $display("ERROR: tier race offset %0d: presented cell lost its place", offset);
      errors++;
    end else if (low_presented >= high_arrival + TierLeadCycles && high_position != 1) begin
      $display(
          "ERROR: tier race offset %0d: class 7 cell stored %0d cycles before a class 0 cell was presented left after it",
          offset, low_presented - high_arrival);
      errors++;
    end
    if (low_presented >= high_arrival + TierLeadCycles) tier_race_early++;
    else tier_race_late++;
  endtask

  // back to back and tier order of three cells on a port that restarts and stays ready
  function automatic void check_three(string what, int first_rx, int first_presented,
                                      cell_t batch[3], longint arrival[3], int apply_cycle);
    int order[3];
    for (int k = 0; k < 3; k++) begin
      order[k] = -1;
      for (int j = 0; j < 3; j++) if (received[first_rx+k].id == batch[j].id) order[k] = j;
      if (order[k] < 0) begin
        $display("ERROR: %s: cell %0d not one of the three", what, received[first_rx+k].id);
        errors++;
        return;
      end
      check_cell(received[first_rx+k], batch[order[k]], what);
    end
    for (int k = 0; k < 2; k++) begin
      longint boundary;
      boundary = ended_cycle[first_presented+k] + 1;
      if (presented_cycle[first_presented+k+1] != boundary) begin
        for (int j = k + 1; j < 3; j++) begin
          if (arrival[order[j]] + TierLeadCycles <= boundary) begin
            $display("ERROR: %s: gap of %0d cycles after cell %0d, cell %0d waited %0d cycles",
                     what, presented_cycle[first_presented+k+1] - boundary, k, batch[order[j]].id,
                     boundary - arrival[order[j]]);
            errors++;
            break;
          end
        end
      end
    end
    for (int k = 1; k < 3; k++) begin
      longint shown;
      shown = presented_cycle[first_presented+k];
      for (int j = k + 1; j < 3; j++) begin
        bit by_copy;
        by_copy = apply_cycle >= 0 && shown <= apply_cycle + 2;
        if (tier_cfg[batch[order[j]].cls] > tier_cfg[batch[order[k]].cls] && !by_copy &&
            arrival[order[j]] + TierLeadCycles <= shown) begin
          $display("ERROR: %s: cell %0d presented in cycle %0d ahead of higher-tier cell %0d",
                   what, batch[order[k]].id, shown, batch[order[j]].id);
          errors++;
        end
      end
    end
  endfunction

  // a class 7 cell reaches the buffer while class 0 cell Y waits chosen behind presented cell X
  int tier_pass_ahead = 0;
  int tier_pass_behind = 0;

  task automatic run_tier_pass(int offset);
    cell_t batch[3];
    longint arrival[3];
    int first_rx;
    int first_presented;

    stall_at_reset_tiers();
    batch[0] = make_cell(next_id++, 0, PayloadMaxBytes);
    batch[1] = make_cell(next_id++, 0, PayloadMaxBytes);
    batch[2] = make_cell(next_id++, 7, PayloadMaxBytes);
    first_rx = received.size();
    first_presented = presented_cycle.size();
    send_cell(batch[0]);
    arrival[0] = arrival_cycle;
    while (!presented) @(negedge clk);
    send_cell(batch[1]);
    arrival[1] = arrival_cycle;
    repeat (4 * SlotCycles) @(negedge clk);

    fork
      begin
        repeat (offset) @(negedge clk);
        send_cell(batch[2]);
        arrival[2] = arrival_cycle;
      end
      begin
        repeat (SlotCycles) @(negedge clk);
        tx_tready = 1'b1;
      end
    join
    while (received.size() < first_rx + 3) @(negedge clk);
    tx_tready = 1'b0;
    repeat (4) @(negedge clk);

    check_three($sformatf("tier pass offset %0d", offset), first_rx, first_presented, batch,
                arrival, -1);
    if (received[first_rx+1].id == batch[2].id) tier_pass_ahead++;
    else tier_pass_behind++;
  endtask

  // an apply of the reset tiers lands while class 0 cell Y, chosen at tier 7, is about to follow
  // presented cell X on a ready port, and class 7 cell H has waited in the buffer at tier 0
  int tier_copy_old = 0;
  int tier_copy_new = 0;

  task automatic run_tier_copy(int offset);
    cell_t batch[3];
    longint arrival[3];
    int first_rx;
    int first_presented;
    int apply_cycle;

    stall_at_reset_tiers();
    tier_cfg[0] = 7;
    tier_cfg[7] = 0;
    apply_cfg();
    batch[0] = make_cell(next_id++, 0, PayloadMaxBytes);
    batch[1] = make_cell(next_id++, 0, PayloadMaxBytes);
    batch[2] = make_cell(next_id++, 7, PayloadMaxBytes);
    first_rx = received.size();
    first_presented = presented_cycle.size();
    send_cell(batch[0]);
    arrival[0] = arrival_cycle;
    while (!presented) @(negedge clk);
    send_cell(batch[2]);
    arrival[2] = arrival_cycle;
    send_cell(batch[1]);
    arrival[1] = arrival_cycle;
    repeat (4 * SlotCycles) @(negedge clk);

    tx_tready = 1'b1;
    repeat (offset) @(negedge clk);
    tier_cfg[0] = 0;
    tier_cfg[7] = 7;
    apply_cfg();
    apply_cycle = int'(cycle) + 1;
    while (received.size() < first_rx + 3) @(negedge clk);
    tx_tready = 1'b0;
    repeat (4) @(negedge clk);

    check_three($sformatf("tier copy offset %0d", offset), first_rx, first_presented, batch,
                arrival, apply_cycle);
    if (received[first_rx+1].id == batch[1].id) tier_copy_old++;
    else tier_copy_new++;
  endtask

  // Output-side marks around the threshold. A stalled port fills the buffer, then the port drains
  // it with stalls while more cells arrive, so the held count passes the threshold from above and
  // below. Odd rounds share one tier, even rounds keep tier c for class c.
  task automatic run_mark(int round);
    int threshold;
    int count;
    int first_rx;
    int total;
    cell_t batch[$];

    stall_at_reset_tiers();
    if (round % 2 == 1) for (int c = 0; c < NumClasses; c++) tier_cfg[c] = 3;
    threshold = 1 + round % ((EgressCells < 12) ? EgressCells : 12);
    egress_mark_cfg = threshold;
    apply_cfg();
    count = threshold + 4;
    if (count > EgressCells) count = EgressCells;
    total = count + count / 2;
    for (int k = 0; k < total; k++) begin
      cell_t entry;
      int kind;
      entry = make_cell(next_id++, $urandom_range(0, 7), $urandom_range(1, PayloadMaxBytes));
      kind  = $urandom_range(0, 7);
      // mostly ECT without CE, and some of each other combination
      entry = with_flags(entry, kind != 5, kind == 6 || kind == 7, kind == 4 || kind == 7);
      batch.push_back(entry);
    end

    first_rx = received.size();
    send_cell(batch[0]);
    while (!presented) @(negedge clk);
    for (int k = 1; k < count; k++) send_cell(batch[k]);
    repeat (2 * SlotCycles) @(negedge clk);
    fork
      for (int k = count; k < total; k++) begin
        repeat ($urandom_range(0, 2 * SlotCycles)) @(negedge clk);
        send_cell(batch[k]);
      end
      while (received.size() < first_rx + total) begin
        tx_tready = ($urandom_range(0, 3) != 0);
        @(negedge clk);
      end
    join
    tx_tready = 1'b0;
    repeat (4) @(negedge clk);
    for (int k = first_rx; k < received.size(); k++) begin
      check_cell(received[k], cell_by_id[received[k].id], $sformatf("mark round %0d", round));
    end

    restart_turns();
  endtask

  // a first beat waits behind a last beat held by the port while its decision changes, by an
  // arrival that reaches the threshold (variant 0) or by an apply that lowers it (variant 1)
  task automatic run_mark_wait(int variant);
    int threshold;
    int first_rx;
    cell_t batch[$];

    stall_at_reset_tiers();
    threshold = 3;
    egress_mark_cfg = threshold;
    apply_cfg();
    for (int k = 0; k < threshold; k++) begin
      batch.push_back(with_flags(make_cell(next_id++, 0, PayloadMaxBytes), 1'b1, 1'b0, 1'b0));
    end
    first_rx = received.size();
    send_cell(batch[0]);
    while (!presented) @(negedge clk);
    for (int k = 1; k < threshold - 1; k++) send_cell(batch[k]);
    repeat (4 * SlotCycles) @(negedge clk);

    tx_tready = 1'b1;
    while (!(tx_tvalid && tx_tlast)) @(negedge clk);
    tx_tready = 1'b0;
    repeat (2) @(negedge clk);
    if (variant == 0) begin
      send_cell(batch[threshold-1]);
    end else begin
      egress_mark_cfg = threshold - 1;
      apply_cfg();
    end
    repeat (2) @(negedge clk);
    tx_tready = 1'b1;
    while (received.size() < first_rx + threshold - 1 + int'(variant == 0)) @(negedge clk);
    tx_tready = 1'b0;
    repeat (4) @(negedge clk);
    for (int k = first_rx; k < received.size(); k++) begin
      check_cell(received[k], cell_by_id[received[k].id], $sformatf("mark wait %0d", variant));
    end
    if (!rewrite_by_id[batch[1].id]) begin
      $display("ERROR: mark wait %0d: the waiting copy was not marked", variant);
      errors++;
    end
    restart_turns();
  endtask

  // the order of the mark cells is not modelled, so a flush of the empty buffer restarts the turns
  task automatic restart_turns();
    flush.flushing[Index] = 1'b1;
    repeat (SlotCycles) @(negedge clk);
    flush.flushing[Index] = 1'b0;
    @(negedge clk);
    model_reset();
  endtask

  // free-running traffic with random backpressure and configuration changes
  task automatic run_stream();
    int first_rx;
    int total;
    int last_id[NumClasses];
    cell_t by_id[int];
    bit stop_ready;

    first_rx = received.size();
    total = StreamCells;
    stop_ready = 0;
    for (int c = 0; c < NumClasses; c++) last_id[c] = -1;
    fork
      begin
        for (int k = 0; k < total; k++) begin
          cell_t entry;
          entry = make_cell(next_id++, $urandom_range(0, 7), $urandom_range(1, PayloadMaxBytes));
          by_id[entry.id] = entry;
          if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3 * SlotCycles)) @(negedge clk);
          if ($urandom_range(0, 200) == 0) begin
            random_cfg($urandom_range(0, 3));
            apply_cfg();
          end
          send_cell(entry);
        end
      end
      begin
        while (!stop_ready) begin
          tx_tready = ($urandom_range(0, 9) < 8);
          @(negedge clk);
          if (received.size() >= first_rx + total) stop_ready = 1;
        end
      end
    join

    for (int k = first_rx; k < received.size(); k++) begin
      cell_t got;
      got = received[k];
      if (!by_id.exists(got.id)) begin
        $display("ERROR: unknown or repeated cell %0d", got.id);
        errors++;
        continue;
      end
      check_cell(got, by_id[got.id], "stream");
      if (got.id <= last_id[got.cls]) begin
        $display("ERROR: class %0d out of order: %0d after %0d", got.cls, got.id, last_id[got.cls]);
        errors++;
      end
      last_id[got.cls] = got.id;
      by_id.delete(got.id);
    end
    if (by_id.size() != 0) begin
      $display("ERROR: %0d cells never sent", by_id.size());
      errors++;
    end
  endtask

  initial begin
    void'($urandom(Seed));
    tx_tready = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      tier_cfg[c] = c;
      quantum_cfg[c] = 256;
    end
    apply_cfg();
    flush.flushing = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_tier_stall(1, 3);
    run_tier_stall(2, 3);
    run_tier_stall(3, 3);
    for (int offset = 0; offset < 3 * SlotCycles; offset++) run_tier_race(offset);
    $display("tier race: %0d offsets with the class 7 cell first by rule, %0d too late for it",
             tier_race_early, tier_race_late);
    if (tier_race_early == 0 || tier_race_late == 0) begin
      $display("ERROR: tier race offsets missed a side of the bound");
      errors++;
    end
    for (int offset = 0; offset < 3 * SlotCycles; offset++) run_tier_pass(offset);
    $display("tier pass: %0d offsets with the class 7 cell second, %0d with it third",
             tier_pass_ahead, tier_pass_behind);
    if (tier_pass_ahead == 0 || tier_pass_behind == 0) begin
      $display("ERROR: tier pass offsets missed a side of the bound");
      errors++;
    end
    for (int offset = 0; offset < 2 * SlotCycles; offset++) run_tier_copy(offset);
    $display("tier copy: %0d offsets with the old order, %0d with the new order", tier_copy_old,
             tier_copy_new);
    if (tier_copy_old == 0 || tier_copy_new == 0) begin
      $display("ERROR: tier copy offsets missed a side of the apply");
      errors++;
    end
    for (int round = 0; round < MarkRounds; round++) run_mark(round);
    run_mark_wait(0);
    run_mark_wait(1);
    $display(
        "marks: threshold less one %0d, at threshold %0d, lower tiers left out %0d, input %0d, changed while waiting %0d, after a stall %0d",
        mark_below, mark_at, mark_tier_excluded, mark_input, mark_refreshed, mark_after_stall);
    $display("marks: CE already set %0d, ECT clear %0d", mark_ce_kept, mark_ect_clear);
    if (mark_below == 0 || mark_at == 0 || mark_tier_excluded == 0 || mark_input == 0 ||
        mark_refreshed == 0 || mark_after_stall == 0 || mark_ce_kept == 0 || mark_ect_clear == 0) begin
      $display("ERROR: mark rounds missed a case");
      errors++;
    end
    input_mark_percent = 15;
    for (int round = 0; round < Rounds; round++) run_round(round);
    for (int run = 0; run < FlushRuns; run++) run_flush(run);
    if (flush_presented_runs == 0 || flush_idle_runs == 0 || flush_arrival_drops == 0) begin
      $display("ERROR: flush runs missed a case: %0d presented, %0d idle, %0d arrivals",
               flush_presented_runs, flush_idle_runs, flush_arrival_drops);
      errors++;
    end
    run_stream();
    tx_tready = 1'b1;
    repeat (10) @(negedge clk);

    // one marked report for each copy rewritten at presentation
    if (marked_by_served.size() == received.size()) begin
      foreach (received[k]) begin
        if (marked_by_served[k] != rewrite_by_id[received[k].id]) begin
          $display("ERROR: cell %0d: marked report %0b, rewritten %0b", received[k].id,
                   marked_by_served[k], rewrite_by_id[received[k].id]);
          errors++;
        end
      end
    end
    $display("marked copies %0d of %0d, first beat to presentation at least %0d cycles",
             mark_total, received.size(), shortest_wait);

    // one credit per cell and one service or discard report per cell, with its class
    if (credits != received.size() + discard_total || served_class.size() != received.size()) begin
      $display("ERROR: %0d cells, %0d discards, %0d credits, %0d service reports", received.size(),
               discard_total, credits, served_class.size());
      errors++;
    end else begin
      foreach (received[k]) begin
        if (served_class[k] != received[k].cls) begin
          $display("ERROR: service report %0d has class %0d, cell class %0d", k, served_class[k],
                   received[k].cls);
          errors++;
        end
      end
    end
    if (received.size() + discard_total != sent_cells.size()) begin
      $display("ERROR: %0d cells sent, %0d received, %0d discarded", sent_cells.size(),
               received.size(), discard_total);
      errors++;
    end
    for (int c = 0; c < NumClasses; c++) begin
      int offered;
      int taken;
      offered = 0;
      taken   = 0;
      foreach (sent_cells[k]) offered += int'(sent_cells[k].cls == c);
      foreach (received[k]) taken += int'(received[k].cls == c);
      if (offered - taken != discards[c]) begin
        $display("ERROR: class %0d: %0d cells not sent, %0d discards reported", c, offered - taken,
                 discards[c]);
        errors++;
      end
    end

    $display("flush runs %0d: presented cell held %0d, none presented %0d, discards %0d",
             FlushRuns, flush_presented_runs, flush_idle_runs, discard_total);
    if (errors == 0) $display("PASS: tb_egress, %0d cells", received.size());
    else $display("FAIL: tb_egress, %0d errors", errors);
    done = 1'b1;
  end

  initial begin
    #20000000;
    $display("FAIL: tb_egress timed out");
    $finish;
  end

endmodule
