module mv_ingress_tb;
  import mv_pkg::*;

  localparam int Lane = (NumPorts > 1) ? 1 : 0;
  localparam int S = SlotCycles;

  // a cell is queued in the first slot that starts at least QueueDelay cycles after its last beat
  localparam int QueueDelay = 8;

  // An admitted cell found malformed is discarded DiscardEnd cycles after its
  // last beat, or DiscardFirst cycles after its first beat when that is later.
  // Admission lowers its count one cycle later, and hands the pointer out
  // again no sooner than DiscardReuse cycles after the discard.
  localparam int DiscardEnd = 2;
  localparam int DiscardFirst = 5;
  localparam int DiscardReuse = SlotCycles + 5;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  logic  sweep_done = 1'b0;
  logic  rx_tvalid = 1'b0;
  logic  rx_tready;
  data_t rx_tdata = '0;
  keep_t rx_tkeep = '1;
  logic  rx_tlast = 1'b0;
  logic  rx_tuser = 1'b0;

  always #5 clk = ~clk;

  mv_slot_if slot ();
  mv_alloc_if alloc ();
  mv_group_lookup_if lookup ();
  mv_enq_req_if enq ();
  mv_cbuf_if cbuf ();
  mv_stats_if stats ();
  mv_read_if read ();
  mv_xbar_if xbar ();
  mv_xbar_if xbar_in ();
  mv_sched_if sched ();
  mv_cell_stream_if cells ();
  mv_cfg_if cfg ();
  mv_voq_enq_if voq_enq ();
  mv_refcnt_if refcnt ();
  mv_arrival_if arrival ();

  mv_slot_timer u_slot_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.timer)
  );

  mv_ingress #(
      .Index(Lane)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot.unit),
      .sweep_done(sweep_done),
      .rx_tvalid (rx_tvalid),
      .rx_tready (rx_tready),
      .rx_tdata  (rx_tdata),
      .rx_tkeep  (rx_tkeep),
      .rx_tlast  (rx_tlast),
      .rx_tuser  (rx_tuser),
      .alloc     (alloc.ingress),
      .lookup    (lookup.ingress),
      .enq       (enq.ingress),
      .cbuf      (cbuf.ingress),
      .stats     (stats.ingress)
  );

  mv_replicator #(
      .Index(Lane)
  ) u_replicator (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot.unit),
      .cfg    (cfg.unit),
      .enq_req(enq.replicator),
      .voq_enq(voq_enq.replicator),
      .refcnt (refcnt.replicator),
      .arrival(arrival.replicator),
      .stats  (stats.replicator)
  );

  mv_cell_buffer u_cell_buffer (
      .clk (clk),
      .cbuf(cbuf.buffer)
  );

  mv_cell_read #(
      .Index(Lane)
  ) u_cell_read (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.unit),
      .read (read.reader),
      .cbuf (cbuf.reader),
      .xbar (xbar.reader)
  );

  mv_crossbar u_crossbar (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.unit),
      .sched(sched.xbar),
      .xbar (xbar_in.xbar),
      .cells(cells.xbar)
  );

  // reference crc, byte-wise ccitt form
  function automatic logic [15:0] crc_ccitt(input byte unsigned bytes[], input int count);
    logic [15:0] crc;
    logic [ 7:0] x;
    crc = 16'hFFFF;
    for (int k = 0; k < count; k++) begin
      x   = crc[15:8] ^ bytes[k];
      x   = x ^ (x >> 4);
      crc = {crc[7:0], 8'h00} ^ {x[3:0], 12'h000} ^ {3'b000, x, 5'b00000} ^ {8'h00, x};
    end
    return crc;
  endfunction

  // check values given with the cell format
  task automatic check_reference_crc();
    byte unsigned text  [] = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    byte unsigned header[] = new[14];
    foreach (header[k]) header[k] = 8'h00;
    header[0] = 8'h05;
    header[1] = 8'h03;
    header[3] = 8'hF0;
    header[4] = 8'h34;
    header[5] = 8'h12;
    if (crc_ccitt(text, 9) != 16'h29B1) fail("reference crc of 123456789");
    if (crc_ccitt(header, 14) != 16'h4704) fail("reference crc of the example header");
  endtask

  // malformation kinds
  typedef enum int {
    KindGood,
    KindCrc,
    KindReserved,
    KindRange,
    KindLength,
    KindKeep,
    KindUser,
    KindEarly,
    KindLate,
    KindCount
  } kind_e;

  class cell_c;
    int id;
    kind_e kind;
    bit header_fail;
    bit body_bad;
    bit multicast;
    int flags;
    int cls;
    int destination;
    data_t beats[$];
    keep_t keeps[$];
    bit users[$];
    bit lasts[$];
    bit alloc_known;
    bit admitted;
    int ptr;
    bit mapped;
    port_mask_t bitmap;
    int first_cycle;
    int last_cycle;
    int last_phase;
    bit ended;
  endclass

  // scoreboard state
  int errors = 0;
  int cycle = 0;
  int next_id = 0;
  int kind_count[KindCount];
  int count_admit = 0;
  int count_drop = 0;
  int count_release = 0;
  int count_discard_kind[KindCount];
  int count_discard_end = 0;
  int count_discard_first = 0;
  int count_discard_both = 0;
  int count_malformed = 0;
  int count_readback = 0;
  int count_multicast = 0;
  int count_resets = 0;
  int count_xbar_beats = 0;
  int count_stalls = 0;
  int max_level = 0;
  int count_queued = 0;
  int count_masked = 0;
  int count_emptied = 0;
  int count_by_phase[SlotCycles];
  int count_by_flags[4];
  int count_marks = 0;
  int slots_by_phase[SlotCycles];

  // replicator expectations, and the outputs in service by slot start
  cell_c queue_wait_q[$];
  port_mask_t active_at[int];

  cell_c sent_q[$];
  cell_c alloc_wait_q[$];
  cell_c lookup_wait_q[$];
  int free_q[$];
  cell_c discard_due[int];
  int returning[int];
  port_mask_t group_table[NumGroups];

  // pending admission and lookup answers, keyed by cycle
  cell_c alloc_answer_cell[int];
  cell_c lookup_answer_cell[int];

  // readback
  cell_c readback_q[$];
  cell_c reading_q[$];
  int reading_issue_q[$];
  int reading_beat;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void reset_pool();
    free_q.delete();
    for (int ptr = 0; ptr < CellsPerInput; ptr++) free_q.push_back(ptr);
    free_q.shuffle();
  endfunction

  // cell generation
  function automatic cell_c make_cell();
    cell_c item;
    byte unsigned header[16];
    logic [15:0] crc;
    int length;
    int beat_count;
    kind_e kind;

    item = new();
    item.id = next_id++;
    kind = KindGood;
    if (rand_range(0, 99) < 40) kind = kind_e'(rand_range(1, KindCount - 1));
    if (kind == KindRange && NumGroups >= 4096 && rand_range(0, 1) == 1) kind = KindLength;
    item.kind = kind;
    kind_count[int'(kind)]++;

    item.multicast = rand_range(0, 2) == 0;
    if (kind == KindRange && NumGroups >= 4096) item.multicast = 1'b0;
    item.cls = rand_range(0, NumClasses - 1);
    item.destination = item.multicast ? rand_range(0, NumGroups - 1) : rand_range(0, NumPorts - 1);
    if (kind == KindRange) begin
      item.destination = item.multicast ? rand_range(NumGroups, 4095) : rand_range(NumPorts, 4095);
    end
    length = rand_range(1, 240);
    if (kind == KindLength) length = (rand_range(0, 1) == 1) ? 0 : rand_range(241, 255);

    // ECT and CE in any combination
    item.flags = rand_range(0, 3);
    foreach (header[k]) header[k] = 8'h00;
    header[0] = 8'(item.cls) | (item.multicast ? 8'h08 : 8'h00) | 8'(item.flags << 4);
    header[1] = 8'(item.destination);
    header[2] = 8'(item.destination >> 8) & 8'h0F;
    header[3] = 8'(length);
    header[4] = 8'($urandom);
    header[5] = 8'($urandom);
    if (kind == KindReserved) begin
      case (rand_range(
          0, 2
      ))
        0: header[0] = header[0] | (8'h40 << rand_range(0, 1));
        1: header[2] = header[2] | (8'h10 << rand_range(0, 3));
        default: header[rand_range(6, 13)] = 8'h01 << rand_range(0, 7);
      endcase
    end
    crc = crc_ccitt(header, 14);
    header[14] = crc[15:8];
    header[15] = crc[7:0];
    if (kind == KindCrc) header[14+rand_range(0, 1)] ^= 8'h01 << rand_range(0, 7);

    item.header_fail = kind inside {KindCrc, KindReserved, KindRange, KindLength};
    item.body_bad = kind inside {KindKeep, KindUser, KindEarly, KindLate};

    beat_count = S;
    if (kind == KindEarly) beat_count = rand_range(1, S - 1);
    if (kind == KindLate) beat_count = S + rand_range(1, S + 3);

    // a body error is sometimes stacked on a header error
    if (item.header_fail && rand_range(0, 4) == 0) begin
      item.body_bad = 1'b1;
      beat_count = S + 1;
    end

    for (int beat = 0; beat < beat_count; beat++) begin
      data_t data;
      for (int word = 0; word < DataWidth / 32; word++) data[32*word+:32] = $urandom;
      if (beat == 0) for (int k = 0; k < 16; k++) data[8*k+:8] = header[k];
      item.beats.push_back(data);
      item.keeps.push_back('1);
      item.users.push_back(1'b0);
      item.lasts.push_back(beat == beat_count - 1);
    end
    if (kind == KindKeep) item.keeps[rand_range(0, S-1)][rand_range(0, BeatBytes-1)] = 1'b0;
    if (kind == KindUser) item.users[rand_range(0, S-1)] = 1'b1;
    return item;
  endfunction

  function automatic bit expect_enqueue(input cell_c item);
    return !item.header_fail && !item.body_bad;
  endfunction

  // the discard of an admitted malformed cell, once both its end and its answer are known
  task automatic schedule_discard(input cell_c item);
    int due;
    if (!(item.ended && item.alloc_known && item.admitted && item.body_bad)) return;
    due = item.last_cycle + DiscardEnd;
    if (item.first_cycle + DiscardFirst > due) due = item.first_cycle + DiscardFirst;
    if (discard_due.exists(due))
      fail($sformatf("cells %0d and %0d discarded in cycle %0d", discard_due[due].id, item.id, due
           ));
    discard_due[due] = item;
  endtask

  task automatic observe_discard();
    cell_c item;
    if (discard_due.exists(cycle)) begin
      item = discard_due[cycle];
      discard_due.delete(cycle);
      if (alloc.discard_valid !== 1'b1 || int'(alloc.discard_ptr) != item.ptr
          || int'(alloc.discard_class) != item.cls) begin
        fail($sformatf(
             "cell %0d kind %s, first beat %0d, last beat %0d: discard of %0d class %0d expected, got %0b %0d %0d",
             item.id,
             item.kind.name(),
             item.first_cycle,
             item.last_cycle,
             item.ptr,
             item.cls,
             alloc.discard_valid,
             alloc.discard_ptr,
             alloc.discard_class
             ));
        return;
      end
      count_release++;
      count_discard_kind[int'(item.kind)]++;
      if (item.last_cycle + DiscardEnd > item.first_cycle + DiscardFirst) count_discard_end++;
      else if (item.last_cycle + DiscardEnd < item.first_cycle + DiscardFirst)
        count_discard_first++;
      else count_discard_both++;
      returning[cycle+DiscardReuse] = item.ptr;
    end else if (alloc.discard_valid !== 1'b0) begin
      fail($sformatf("unexpected discard of %0d", alloc.discard_ptr));
    end
    if (returning.exists(cycle)) begin
      free_q.push_front(returning[cycle]);
      returning.delete(cycle);
    end
  endtask

  // crossbar reference
  localparam int Ring = 64;
  data_t in_history[Ring][NumPorts];
  port_mask_t mark_history[Ring][NumPorts];
  port_mask_t window_valid;
  port_mask_t pending_window;
  int commit_cycle_ring[Ring];
  port_mask_t commit_valid_ring[Ring];
  port_t commit_src_ring[Ring][NumPorts];

  // stimulus state
  cell_c tx_cell;
  int tx_beat;
  bit tx_holding;
  int gap_mode;
  int cells_to_send;
  int reset_at[$];
  bit draining = 1'b0;

  initial begin
    int seed;
    int cell_target;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cells=%d", cell_target)) cell_target = 2000;
    void'($urandom(seed));
    $display("ingress unit test: N=%0d W=%0d S=%0d C=%0d G=%0d seed %0d", NumPorts, DataWidth, S,
             CellsPerInput, NumGroups, seed);

    check_reference_crc();
    foreach (commit_cycle_ring[k]) commit_cycle_ring[k] = -1;
    foreach (group_table[g]) group_table[g] = port_mask_t'({$urandom, $urandom});
    reset_pool();
    cells_to_send = cell_target;
    reset_at.push_back(cell_target / 3 + rand_range(0, 50));
    reset_at.push_back(2 * cell_target / 3 + rand_range(0, 50));

    cfg.active = '0;
    cfg.out_active = '1;
    read.valid = 1'b0;
    read.ptr = '0;
    alloc.rsp_valid = 1'b0;
    alloc.rsp_ok = 1'b0;
    alloc.rsp_ptr = '0;
    lookup.rsp_valid = '0;
    foreach (lookup.rsp_bitmap[i]) lookup.rsp_bitmap[i] = '0;
    sched.src_valid = '0;
    foreach (sched.src[j]) sched.src[j] = '0;
    xbar_in.in_valid = '0;
    foreach (xbar_in.in_data[i]) xbar_in.in_data[i] = '0;
    foreach (xbar_in.in_mark[i]) xbar_in.in_mark[i] = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cycle++;
      step();
      if (cells_to_send == 0 && tx_cell == null && sent_q.size() == 0 && readback_q.size() == 0
          && reading_q.size() == 0 && cycle > 100) begin
        break;
      end
      if (cycle > 200 * cell_target + 10000) begin
        fail("timeout");
        break;
      end
    end

    // let the last crossbar cells through, then stop committing
    draining = 1'b1;
    repeat (4 * S) begin
      @(negedge clk);
      cycle++;
      step();
    end
    report();
    $finish;
  end

  // one cycle: observe this cycle's outputs, then drive this cycle's inputs
  task automatic step();
    observe_queue();
    observe_enqueue();
    observe_discard();
    observe_requests();
    observe_readback();
    observe_crossbar();
    observe_level();
    drive_active();
    if (drive_reset()) begin
      drive_crossbar(1'b1);
    end else begin
      // rx_tready follows rst_n and sweep_done in the same cycle
      #1;
      drive_answers();
      drive_receive();
      drive_read();
      drive_crossbar(1'b0);
    end
  endtask

  task automatic observe_level();
    int level;
    level = int'(u_ingress.u_elastic.level_q);
    if (level > max_level) max_level = level;
  endtask

  task automatic observe_enqueue();
    cell_c item;
    if (!(enq.valid || stats.malformed[Lane])) return;
    if (sent_q.size() == 0) begin
      fail("enqueue or malformed pulse without a cell");
      return;
    end
    item = sent_q.pop_front();
    if (stats.malformed[Lane] != (item.header_fail || item.body_bad)) begin
      fail($sformatf(
           "cell %0d kind %s: malformed pulse %0b", item.id, item.kind.name(), stats.malformed[Lane]
           ));
    end
    if (stats.malformed[Lane]) count_malformed++;
    if (!item.header_fail && !item.alloc_known) begin
      fail($sformatf("cell %0d retired before its admission answer", item.id));
    end
    if (enq.valid != expect_enqueue(item)) begin
      fail($sformatf(
           "cell %0d kind %s admitted %0b: enqueue pulse %0b",
           item.id,
           item.kind.name(),
           item.admitted,
           enq.valid
           ));
      return;
    end
    if (!enq.valid) return;
    queue_wait_q.push_back(item);

    if (!item.mapped) fail($sformatf("cell %0d enqueued before its group lookup", item.id));
    if (int'(enq.cls) != item.cls || enq.bitmap != item.bitmap) begin
      fail($sformatf(
           "cell %0d: class %0d bitmap %h, expected %0d %h",
           item.id,
           enq.cls,
           enq.bitmap,
           item.cls,
           item.bitmap
           ));
    end
    if (item.admitted) begin
      count_admit++;
      if (enq.kind != EnqAdmit || int'(enq.ptr) != item.ptr) begin
        fail($sformatf(
             "cell %0d: expected admit of %0d, got kind %s ptr %0d",
             item.id,
             item.ptr,
             enq.kind.name(),
             enq.ptr
             ));
      end
      readback_q.push_back(item);
    end else begin
      count_drop++;
      if (enq.kind != EnqDrop)
        fail($sformatf("cell %0d: expected drop, got %s", item.id, enq.kind.name()));
    end
  endtask

  // The replicator acts in PhEnqueue of the first slot starting QueueDelay or more cycles after
  // the last beat, and masks the set with the outputs in service in that same slot. A cell
  // released after a short final beat counts from the cycle in which S beats would have ended.
  function automatic int queue_cycle(input cell_c item);
    int last;
    int start;
    last = item.last_cycle;
    if (item.first_cycle + S - 1 > last) last = item.first_cycle + S - 1;
    start = item.last_cycle - item.last_phase;
    start += S * ((last - start + QueueDelay + S - 1) / S);
    return start + PhEnqueue;
  endfunction

  task automatic observe_queue();
    cell_c item;
    port_mask_t expect_mask;
    int expect_cycle;
    bit any;

    any = voq_enq.valid || refcnt.init_valid || refcnt.release_valid || arrival.valid
        || stats.accepted[Lane] || stats.dropped[Lane];
    if (queue_wait_q.size() != 0 && cycle > queue_cycle(queue_wait_q[0])) begin
      fail($sformatf(
           "cell %0d not queued in cycle %0d", queue_wait_q[0].id, queue_cycle(queue_wait_q[0])));
      void'(queue_wait_q.pop_front());
    end
    if (!any) return;
    if (queue_wait_q.size() == 0) begin
      fail("replicator output without a request");
      return;
    end
    item = queue_wait_q.pop_front();
    expect_cycle = queue_cycle(item);
    if (cycle != expect_cycle) begin
      fail($sformatf(
           "cell %0d, last beat in cycle %0d phase %0d: queued in cycle %0d, expected %0d",
           item.id,
           item.last_cycle,
           item.last_phase,
           cycle,
           expect_cycle
           ));
      return;
    end
    count_by_phase[item.last_phase]++;
    slots_by_phase[item.last_phase] =
        (expect_cycle - PhEnqueue - (item.last_cycle - item.last_phase)) / S;

    expect_mask = item.bitmap & active_at[cycle-PhEnqueue];
    if (expect_mask != item.bitmap) count_masked++;

    if (item.admitted && expect_mask == '0) begin
      count_emptied++;
      if (!refcnt.release_valid || int'(refcnt.release_ptr) != item.ptr || voq_enq.valid
          || refcnt.init_valid || arrival.valid || stats.accepted[Lane]
          || !stats.dropped[Lane]) begin
        fail($sformatf("cell %0d: expected release of %0d", item.id, item.ptr));
      end
    end else if (item.admitted) begin
      count_queued++;
      if (!voq_enq.valid || voq_enq.bitmap != expect_mask || int'(voq_enq.ptr) != item.ptr
          || int'(voq_enq.cls) != item.cls) begin
        fail($sformatf(
             "cell %0d: queued ptr %0d class %0d bitmap %h, expected %0d %0d %h",
             item.id,
             voq_enq.ptr,
             voq_enq.cls,
             voq_enq.bitmap,
             item.ptr,
             item.cls,
             expect_mask
             ));
      end
      if (!refcnt.init_valid || int'(refcnt.init_ptr) != item.ptr
          || int'(refcnt.init_count) != $countones(
              expect_mask
          )) begin
        fail($sformatf(
             "cell %0d: reference count %0d, expected %0d",
             item.id,
             refcnt.init_count,
             $countones(
                 expect_mask
             )
             ));
      end
      if (!arrival.valid || arrival.dropped || arrival.bitmap != expect_mask
          || !stats.accepted[Lane] || stats.dropped[Lane] || refcnt.release_valid) begin
        fail($sformatf("cell %0d: arrival or counters of a queued cell", item.id));
      end
    end else begin
      if (!arrival.valid || !arrival.dropped || arrival.bitmap != expect_mask
          || int'(arrival.cls) != item.cls || voq_enq.valid || refcnt.init_valid
          || refcnt.release_valid || stats.accepted[Lane] || !stats.dropped[Lane]) begin
        fail($sformatf("cell %0d: dropped arrival expected", item.id));
      end
    end
  endtask

  // outputs in service, redrawn at every slot start, mostly all enabled
  task automatic drive_active();
    if (slot.phase == phase_t'(0)) begin
      port_mask_t drawn;
      drawn = '1;
      if (rand_range(0, 2) == 0) drawn = port_mask_t'({$urandom, $urandom});
      if (rand_range(0, 19) == 0) drawn = '0;
      cfg.out_active   = drawn;
      active_at[cycle] = drawn;
      if (active_at.exists(cycle - 64 * S)) active_at.delete(cycle - 64 * S);
    end
  endtask

  task automatic observe_requests();
    cell_c item;
    if (alloc.req) begin
      if (alloc_wait_q.size() == 0) begin
        fail("admission request without a checked header");
      end else begin
        item = alloc_wait_q.pop_front();
        if (int'(alloc.req_class) != item.cls) fail($sformatf("cell %0d: request class", item.id));
        alloc_answer_cell[cycle+AllocLatency] = item;
      end
    end
    if (lookup.req[Lane]) begin
      if (lookup_wait_q.size() == 0) begin
        fail("group lookup without a multicast header");
      end else begin
        item = lookup_wait_q.pop_front();
        if (int'(lookup.group[Lane]) != item.destination) begin
          fail($sformatf("cell %0d: lookup group %0d", item.id, lookup.group[Lane]));
        end
        item.bitmap = group_table[item.destination];
        lookup_answer_cell[cycle+rand_range(1, GroupLookupMaxLatency)] = item;
      end
    end
    for (int lane = 0; lane < NumPorts; lane++) begin
      if (lane != Lane && lookup.req[lane] !== 1'b0) fail("lookup request on a foreign lane");
    end
  endtask

  task automatic observe_readback();
    if (!xbar.in_valid[Lane]) return;
    if (reading_q.size() == 0) begin
      fail("item read beat without a read");
      return;
    end
    if (cycle != reading_issue_q[0] + 2 + reading_beat) fail("item read beat out of time");
    if (xbar.in_data[Lane] != reading_q[0].beats[reading_beat]) begin
      fail($sformatf(
           "cell %0d ptr %0d beat %0d read back wrong",
           reading_q[0].id,
           reading_q[0].ptr,
           reading_beat
           ));
    end
    reading_beat++;
    if (reading_beat == S) begin
      count_by_flags[reading_q[0].flags]++;
      free_q.push_back(reading_q[0].ptr);
      void'(reading_q.pop_front());
      void'(reading_issue_q.pop_front());
      reading_beat = 0;
      count_readback++;
    end
  endtask

  task automatic observe_crossbar();
    for (int out = 0; out < NumPorts; out++) begin
      bit expect_valid;
      int beat;
      int commit_cycle;
      data_t expect_data;
      bit expect_mark;
      port_t source;
      // beat b of the cell committed in cycle t arrives at t + 5 + b
      beat = (int'(slot.phase) - (PhDequeue + 4) + 2 * S) % S;
      commit_cycle = cycle - (PhDequeue + 4 - PhCommit) - beat;
      expect_valid = 1'b0;
      if (commit_cycle > 0 && commit_cycle_ring[commit_cycle%Ring] == commit_cycle
          && commit_valid_ring[commit_cycle%Ring][out]) begin
        expect_valid = 1'b1;
        source = commit_src_ring[commit_cycle%Ring][out];
        expect_data = in_history[(cycle-2)%Ring][source];
        // the input-side mark is taken with the first beat only
        expect_mark = beat == 0 && mark_history[(cycle-2)%Ring][source][out];
      end
      if (cells.valid[out] != expect_valid) begin
        fail($sformatf("crossbar output %0d valid %0b", out, cells.valid[out]));
      end else if (expect_valid) begin
        count_xbar_beats++;
        if (cells.data[out] != expect_data) fail($sformatf("crossbar output %0d data", out));
        if (cells.first[out] != (beat == 0)) fail($sformatf("crossbar output %0d first", out));
        if (cells.last[out] != (beat == S - 1)) fail($sformatf("crossbar output %0d last", out));
        if (cells.mark[out] != expect_mark) fail($sformatf("crossbar output %0d mark", out));
        count_marks += int'(expect_mark);
      end else if (cells.first[out] || cells.last[out] || cells.mark[out]) begin
        fail($sformatf("crossbar output %0d marker without valid", out));
      end
    end
  endtask

  function automatic bit drive_reset();
    bit due;
    // the first reset lands inside a cell, the second anywhere
    due = reset_at.size() != 0 && next_id >= reset_at[0] && rand_range(0, 3) == 0;
    if (reset_at.size() == 2 && !(tx_cell != null && tx_beat > 0)) due = 1'b0;
    if (due) begin
      void'(reset_at.pop_front());
      count_resets++;
      $display("reset at cycle %0d, %0d cells sent", cycle, next_id);
      rst_n = 1'b0;
      rx_tvalid = 1'b0;
      tx_cell = null;
      tx_holding = 1'b0;
      sent_q.delete();
      alloc_wait_q.delete();
      lookup_wait_q.delete();
      alloc_answer_cell.delete();
      lookup_answer_cell.delete();
      discard_due.delete();
      returning.delete();
      readback_q.delete();
      queue_wait_q.delete();
      reading_q.delete();
      reading_issue_q.delete();
      reading_beat = 0;
      foreach (commit_cycle_ring[k]) commit_cycle_ring[k] = -1;
      reset_pool();
      alloc.rsp_valid = 1'b0;
      lookup.rsp_valid = '0;
      read.valid = 1'b0;
      sched.src_valid = '0;
      sweep_done = 1'b0;
      return 1'b1;
    end
    rst_n = 1'b1;
    if (!sweep_done && rand_range(0, 19) == 0) sweep_done = 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_answers();
    alloc.rsp_valid = 1'b0;
    alloc.rsp_ok = 1'b0;
    alloc.rsp_ptr = ptr_t'($urandom);
    if (alloc_answer_cell.exists(cycle)) begin
      cell_c item = alloc_answer_cell[cycle];
      alloc_answer_cell.delete(cycle);
      item.alloc_known = 1'b1;
      item.admitted = free_q.size() != 0 && rand_range(0, 9) < 8;
      alloc.rsp_valid = 1'b1;
      alloc.rsp_ok = item.admitted;
      if (item.admitted) begin
        item.ptr = free_q.pop_front();
        alloc.rsp_ptr = ptr_t'(item.ptr);
      end
      schedule_discard(item);
    end

    lookup.rsp_valid = '0;
    lookup.rsp_bitmap[Lane] = port_mask_t'({$urandom, $urandom});
    if (lookup_answer_cell.exists(cycle)) begin
      cell_c item = lookup_answer_cell[cycle];
      lookup_answer_cell.delete(cycle);
      item.mapped = 1'b1;
      lookup.rsp_valid[Lane] = 1'b1;
      lookup.rsp_bitmap[Lane] = item.bitmap;
    end
  endtask

  task automatic drive_receive();
    // a beat not taken last cycle stays on the port, unchanged
    if (tx_holding) begin
      if (rx_tready) begin
        tx_holding = 1'b0;
        take_beat();
      end else if (tx_beat > 0) begin
        count_stalls++;
        fail("receive stalled inside a cell");
      end
      return;
    end
    rx_tvalid = 1'b0;

    if (tx_cell == null && cells_to_send > 0) begin
      tx_cell = make_cell();
      tx_beat = 0;
      cells_to_send--;
      if (rand_range(0, 9) == 0) gap_mode = rand_range(0, 2);
    end
    if (tx_cell == null) return;

    // gaps: none, short or long
    case (gap_mode)
      1: if (rand_range(0, 3) == 0) return;
      2: if (rand_range(0, 1) == 0 || (tx_beat == 0 && rand_range(0, 3) == 0)) return;
      default: ;
    endcase

    rx_tvalid = 1'b1;
    rx_tdata  = tx_cell.beats[tx_beat];
    rx_tkeep  = tx_cell.keeps[tx_beat];
    rx_tuser  = tx_cell.users[tx_beat];
    rx_tlast  = tx_cell.lasts[tx_beat];
    if (rx_tready) begin
      take_beat();
    end else begin
      tx_holding = 1'b1;
      if (tx_beat > 0) begin
        count_stalls++;
        fail("receive stalled inside a cell");
      end
    end
  endtask

  task automatic take_beat();
    if (tx_beat == 0) begin
      tx_cell.first_cycle = cycle;
      sent_q.push_back(tx_cell);
      if (!tx_cell.header_fail) begin
        alloc_wait_q.push_back(tx_cell);
        if (tx_cell.multicast) begin
          lookup_wait_q.push_back(tx_cell);
          count_multicast++;
        end else begin
          tx_cell.mapped = 1'b1;
          tx_cell.bitmap = port_mask_t'(1) << tx_cell.destination;
        end
      end
    end
    tx_beat++;
    if (tx_beat == tx_cell.beats.size()) begin
      tx_cell.last_cycle = cycle;
      tx_cell.last_phase = int'(slot.phase);
      tx_cell.ended = 1'b1;
      schedule_discard(tx_cell);
      tx_cell = null;
      tx_beat = 0;
    end
  endtask

  task automatic drive_read();
    read.valid = 1'b0;
    if (slot.phase == phase_t'(PhDequeue) && readback_q.size() != 0 && rand_range(0, 3) != 0) begin
      cell_c item = readback_q.pop_front();
      read.valid = 1'b1;
      read.ptr   = ptr_t'(item.ptr);
      reading_q.push_back(item);
      reading_issue_q.push_back(cycle);
    end
  endtask

  task automatic drive_crossbar(input bit in_reset);
    data_t row[NumPorts];
    port_mask_t marks[NumPorts];
    // input windows open at PhDequeue + 2 and hold their valid for a slot
    if (slot.phase == phase_t'((PhDequeue + 2) % S)) window_valid = pending_window;
    xbar_in.in_valid = window_valid;
    for (int i = 0; i < NumPorts; i++) begin
      for (int word = 0; word < DataWidth / 32; word++) row[i][32*word+:32] = $urandom;
      xbar_in.in_data[i] = row[i];
      marks[i] = port_mask_t'({$urandom, $urandom});
      xbar_in.in_mark[i] = marks[i];
    end
    in_history[cycle%Ring] = row;
    mark_history[cycle%Ring] = marks;

    sched.src_valid = '0;
    for (int out = 0; out < NumPorts; out++) sched.src[out] = port_t'($urandom);
    if (slot.phase == phase_t'(PhCommit) && !in_reset && !draining) begin
      port_mask_t next_window;
      // the window of this commit opens three cycles later, drawn here
      next_window = port_mask_t'({$urandom, $urandom});
      for (int out = 0; out < NumPorts; out++) begin
        int source;
        source = rand_range(0, NumPorts - 1);
        sched.src[out] = port_t'(source);
        sched.src_valid[out] = rand_range(0, 3) != 0 && next_window[source];
      end
      pending_window = next_window;
      commit_cycle_ring[cycle%Ring] = cycle;
      commit_valid_ring[cycle%Ring] = sched.src_valid;
      commit_src_ring[cycle%Ring] = sched.src;
    end
  endtask

  task automatic report();
    int minimum;
    minimum = 5;
    $display("cells %0d: admit %0d drop %0d release %0d malformed %0d multicast %0d", next_id,
             count_admit, count_drop, count_release, count_malformed, count_multicast);
    $display("read back %0d cells, crossbar beats %0d, resets %0d, elastic peak %0d",
             count_readback, count_xbar_beats, count_resets, max_level);
    $display("queued %0d (masked %0d), emptied by the mask %0d", count_queued, count_masked,
             count_emptied);
    for (int phase = 0; phase < S; phase++) begin
      $display("  last beat in phase %0d: %0d cells, queued %0d slots later", phase,
               count_by_phase[phase], slots_by_phase[phase]);
    end
    $display("read back by ECT and CE: %0d %0d %0d %0d, crossbar marks %0d", count_by_flags[0],
             count_by_flags[1], count_by_flags[2], count_by_flags[3], count_marks);
    foreach (count_by_flags[flags]) begin
      if (count_by_flags[flags] < minimum)
        fail($sformatf("too few cells read back with flags %0d", flags));
    end
    if (count_marks < minimum) fail("too few crossbar marks");
    $display("discards: %0d set by the last beat, %0d by the answer, %0d by both",
             count_discard_end, count_discard_first, count_discard_both);
    if (count_discard_end < minimum || count_discard_first < minimum || count_discard_both < 1) begin
      fail("too few discards of each timing");
    end
    foreach (count_discard_kind[kind]) begin
      kind_e name;
      name = kind_e'(kind);
      if (name inside {KindKeep, KindUser, KindEarly, KindLate}) begin
        $display("  discards of %s: %0d", name.name(), count_discard_kind[kind]);
        if (count_discard_kind[kind] < minimum)
          fail($sformatf("too few discards of %s", name.name()));
      end
    end
    for (int kind = 0; kind < KindCount; kind++) begin
      kind_e name;
      name = kind_e'(kind);
      $display("  %s: %0d", name.name(), kind_count[kind]);
      if (kind_count[kind] < minimum) fail($sformatf("too few cells of kind %s", name.name()));
    end
    if (count_admit < minimum || count_drop < minimum || count_release < minimum
        || count_readback < minimum || count_resets < 2 || count_xbar_beats < minimum
        || count_queued < minimum || count_masked < minimum || count_emptied < minimum) begin
      fail("scenario coverage too low");
    end
    if (errors == 0) $display("PASS ingress");
    else $fatal(1, "FAIL ingress: %0d errors", errors);
  endtask

endmodule
