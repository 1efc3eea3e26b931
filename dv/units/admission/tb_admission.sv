module tb_admission;
  import mv_pkg::*;

  localparam int Index = 1;
  localparam int Cells = CellsPerInput;

  // a free reaches the admission rule and BUF_USED within FreeWindow cycles,
  // and a freed pointer can be handed out again within SlotCycles + ReturnWindow
  localparam int FreeWindow = 12;
  localparam int ReturnWindow = 16;
  localparam int ResetSettle = 8;

  // a class count reaches the admission rule within RuleLag cycles, and xoff
  // follows the counts within one slot, an admission that reaches a limit
  // within one cycle. An admission of the class just after a free holds its
  // xon point three more cycles, which a slot of four cycles does not cover.
  localparam int RuleLag = SlotCycles;
  localparam int XoffLag = SlotCycles + 3;
  localparam int XoffFreeLag = 3;
  localparam int XoffConfigLag = 2;
  localparam int Settle = 3 * SlotCycles;

  // The ingress discards an admitted malformed cell two cycles after its last
  // beat at the earliest, and requests two cycles after a first beat. A cell
  // whose first beat comes 4 or more cycles after the last beat of a discarded
  // one is decided without it, so a request DiscardSeen or more cycles after a
  // discard sees it, and an earlier one does not. The discarded pointer goes
  // back to the free list no sooner than DiscardReuse cycles after the discard.
  localparam int DiscardSeen = 4;
  localparam int DiscardReuse = SlotCycles + 3;
  localparam int DiscardGap = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_alloc_if alloc ();
  mv_refcnt_if refcnt ();
  mv_ecc_link_if ecc_link ();
  mv_err_if err ();
  mv_sched_if sched ();
  mv_stats_if stats ();
  mv_limit_if limit ();
  logic [NumClasses-1:0] xoff;

  mv_slot_timer u_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.timer)
  );

  mv_admission #(
      .Index(Index)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot.unit),
      .cfg     (cfg.unit),
      .alloc   (alloc.admission),
      .refcnt  (refcnt.admission),
      .ecc_link(ecc_link.admission),
      .err     (err.admission),
      .sched   (sched.admission),
      .stats   (stats.admission),
      .limit   (limit.admission),
      .xoff    (xoff)
  );

  // model of the buffer
  typedef struct {
    int cls;
    int remaining;
    bit queued;
  } cell_t;

  typedef struct {
    int ptr;
    int cls;
    int cycle;
    bit from_count;
    bit seen;
    bit discarded;
  } free_t;

  typedef struct {
    int cycle;
    int cls;
    int free_now;
    int free_late;
    bit must_admit;
    bit may_admit;
    bit lossless;
    bit lossless_either;
    bit decided;
    bit admitted;
  } request_t;

  // configuration of the limits as the testbench drove it
  typedef struct {
    int reserved[NumClasses];
    int headroom[NumClasses];
    int alpha[NumClasses];
    bit lossless[NumClasses];
    int hysteresis;
  } limits_t;

  // a class count lowered by a free, kept for the late view
  typedef struct {
    int cls;
    int cycle;
    bit from_head;
    bit discarded;
  } uncount_t;

  typedef struct {
    int cls;
    int cycle;
  } unseen_t;

  // rule outcomes
  localparam int RuleDrop = 0;
  localparam int RuleReserved = 1;
  localparam int RuleShared = 2;
  localparam int RuleHeadroom = 3;

  cell_t cells[int];
  int use_count[NumClasses];
  int used_total;
  limits_t limits;
  limits_t limits_before;
  limits_t limits_recent[$];
  int limits_cycle;
  int net_count[NumClasses];
  int head_count[NumClasses];
  uncount_t applied[$];
  unseen_t unseen[$];
  bit xoff_model[NumClasses];
  bit [NumClasses-1:0] reached_model;
  bit [NumClasses-1:0] reached_before;
  int reset_end_cycle;
  int prompt_rises;
  bit [NumClasses-1:0] xoff_history[$];
  int lossless_drops;
  int xoff_rises;
  int xoff_falls;
  // lossy classes at their limit on the counts of the xoff model, two cycles back at most
  bit [NumClasses-1:0] lossy_history[$];
  int lossy_limit_cycles;
  int limit_checks;
  int headroom_admits;
  int zero_frees;
  int flushes;
  int same_cell_flushes;
  bit [NumClasses-1:0] xoff_last;
  free_t recent[$];
  int last_free[int];
  int last_discard[int];
  int last_discard_cycle;
  int discards;
  int discard_meetings;
  int discard_zero_meetings;
  int waiting[$];
  int queued[$];
  request_t pending[$];

  int cycle;
  int last_request;
  int errors;
  int unsigned rng;

  // observed reports
  int sbe_seen;
  int dbe_seen;
  int dbe_cycle;
  mem_id_t dbe_mem_seen;
  ptr_t dbe_addr_seen;
  int dbe_mem_counts[NumMems];
  int next_inject_seen;
  bit next_inject_double_seen;
  bit fence_seen;
  int fence_cycle;
  bit push_seen_fenced;
  int last_ptr;
  bit last_ok;
  int answers;
  int refusals;
  int grants;

  // statistics of the rule
  int forced_admits;
  int forced_refusals;
  int free_limited;

  function automatic int unsigned rand_below(int unsigned bound);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (bound == 0) ? 0 : rng % bound;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // free pool of the specification on one view of the counts
  function automatic longint free_pool(limits_t l, int nets[NumClasses]);
    longint pool;
    longint shared_sum;
    pool = Cells;
    shared_sum = 0;
    for (int c = 0; c < NumClasses; c++) begin
      pool -= l.reserved[c];
      if (l.lossless[c]) pool -= l.headroom[c];
      if (nets[c] > l.reserved[c]) shared_sum += nets[c] - l.reserved[c];
    end
    if (pool < 0) pool = 0;
    return (pool > shared_sum) ? pool - shared_sum : 0;
  endfunction

  function automatic int shared_of(limits_t l, int nets[NumClasses], int cls);
    return (nets[cls] > l.reserved[cls]) ? nets[cls] - l.reserved[cls] : 0;
  endfunction

  // first rule of the admission table that holds, the buffer and fence aside
  function automatic int rule(limits_t l, int cls, int nets[NumClasses], int heads[NumClasses]);
    longint free_cells;
    free_cells = free_pool(l, nets);
    if (nets[cls] < l.reserved[cls]) return RuleReserved;
    if (64 * longint'(shared_of(l, nets, cls)) < (free_cells << l.alpha[cls])) return RuleShared;
    if (l.lossless[cls] && heads[cls] < l.headroom[cls]) return RuleHeadroom;
    return RuleDrop;
  endfunction

  function automatic bit limit_reached(limits_t l, int cls, int nets[NumClasses]);
    return nets[cls] >= l.reserved[cls] &&
        64 * longint'(shared_of(l, nets, cls)) >= (free_pool(l, nets) << l.alpha[cls]);
  endfunction

  function automatic longint xon_point(limits_t l, int cls, int nets[NumClasses]);
    longint point;
    point = l.reserved[cls] + ((free_pool(l, nets) << l.alpha[cls]) >> 6) - l.hysteresis;
    return (point > l.reserved[cls] / 2) ? point : l.reserved[cls] / 2;
  endfunction

  // counts with the frees of the last RuleLag cycles taken back, or with
  // the discards of the last DiscardSeen cycles alone
  function automatic void late_view(output int nets[NumClasses], output int heads[NumClasses],
                                    input bit discards_only);
    for (int c = 0; c < NumClasses; c++) begin
      nets[c]  = net_count[c];
      heads[c] = head_count[c];
    end
    foreach (applied[index]) begin
      if (applied[index].discarded ? applied[index].cycle > cycle - DiscardSeen :
          !discards_only && applied[index].cycle >= cycle - RuleLag) begin
        if (applied[index].from_head) heads[applied[index].cls]++;
        else nets[applied[index].cls]++;
      end
    end
  endfunction

  function automatic void reset_model();
    cells.delete();
    recent.delete();
    last_free.delete();
    last_discard.delete();
    last_discard_cycle = -100;
    waiting.delete();
    queued.delete();
    pending.delete();
    for (int c = 0; c < NumClasses; c++) begin
      use_count[c]  = 0;
      net_count[c]  = 0;
      head_count[c] = 0;
      xoff_model[c] = 1'b0;
    end
    applied.delete();
    unseen.delete();
    xoff_history.delete();
    lossy_history.delete();
    limits_recent.delete();
    reached_model = '0;
    reset_end_cycle = cycle;
    used_total = 0;
    fence_seen = 1'b0;
    dbe_seen = 0;
    for (int m = 0; m < NumMems; m++) dbe_mem_counts[m] = 0;
    push_seen_fenced = 1'b0;
    last_request = -100;
  endfunction

  function automatic void drive_idle();
    alloc.req = 1'b0;
    alloc.req_class = '0;
    refcnt.init_valid = 1'b0;
    refcnt.init_ptr = '0;
    refcnt.init_count = '0;
    refcnt.release_valid = 1'b0;
    refcnt.release_ptr = '0;
    alloc.discard_valid = 1'b0;
    alloc.discard_ptr = '0;
    alloc.discard_class = '0;
    refcnt.dec_valid = 1'b0;
    refcnt.flush_valid = 1'b0;
    refcnt.flush_ptr = '0;
    refcnt.dec_ptr = '0;
    refcnt.dec_count = '0;
    ecc_link.sbe_count = '0;
    ecc_link.dbe = 1'b0;
    ecc_link.dbe_addr = '0;
    err.inject_valid = 1'b0;
    err.inject_input = '0;
    err.inject_mem = '0;
    err.inject_double = 1'b0;
  endfunction

  function automatic void drive_limits(limits_t values);
    limits_before = limits;
    limits_cycle = cycle;
    limits = values;
    for (int c = 0; c < NumClasses; c++) begin
      cfg.active.reserved_min[c] = len_t'(values.reserved[c]);
      cfg.active.headroom[c] = len_t'(values.headroom[c]);
      cfg.active.alpha[c] = alpha_t'(values.alpha[c]);
      cfg.active.lossless[c] = values.lossless[c];
    end
    cfg.active.xon_hysteresis = len_t'(values.hysteresis);
  endfunction

  // reserved minimum only, every class lossy with the reset alpha
  function automatic void set_reserved(int values[NumClasses]);
    limits_t next;
    next = quiet_limits();
    for (int c = 0; c < NumClasses; c++) next.reserved[c] = values[c];
    drive_limits(next);
  endfunction

  function automatic void record_free(int ptr, bit from_count, bit discarded = 1'b0);
    free_t entry;
    entry.ptr = ptr;
    entry.cls = cells[ptr].cls;
    entry.cycle = cycle;
    entry.from_count = from_count;
    entry.seen = 1'b0;
    entry.discarded = discarded;
    recent.push_back(entry);
    if (discarded) last_discard[ptr] = cycle;
    else unseen.push_back('{cls: entry.cls, cycle: cycle});
    use_count[entry.cls]--;
    used_total--;
    last_free[ptr] = cycle;
    cells.delete(ptr);
  endfunction

  // stimulus, called in the cycle the value is driven
  function automatic void request(int cls);
    int free_now;
    int free_late;
    request_t entry;
    if (cycle - last_request < SlotCycles) fail("testbench requests too close");
    last_request = cycle;
    free_now = Cells - used_total;
    free_late = Cells - used_total;
    foreach (recent[index]) begin
      if (recent[index].cycle > cycle - SlotCycles) free_now--;
      if (recent[index].cycle >= cycle - SlotCycles - ReturnWindow) free_late--;
    end
    entry = '{default: 0};
    entry.cycle = cycle;
    entry.cls = cls;
    entry.free_now = free_now;
    entry.free_late = free_late;
    entry.lossless = limits.lossless[cls];
    entry.lossless_either = (cycle - limits_cycle) < RuleLag
        && limits_before.lossless[cls] != limits.lossless[cls];
    if (free_late <= 0 && free_now > 0) free_limited++;
    pending.push_back(entry);
    alloc.req = 1'b1;
    alloc.req_class = class_t'(cls);
  endfunction

  // The unit decides in the request cycle. The rule is checked against the
  // counts with and without the frees of the last RuleLag cycles, and against
  // both configurations in the cycles after a change. Where both charges are
  // allowed the unit's choice is followed.
  function automatic void judge(int index);
    int nets_now[NumClasses];
    int heads_now[NumClasses];
    int nets_late[NumClasses];
    int heads_late[NumClasses];
    int rules[4];
    bit fresh;
    bit net_allowed;
    bit head_allowed;
    bit admitted;
    bit to_head;
    int cls;

    cls = pending[index].cls;
    late_view(nets_late, heads_late, 1'b0);
    late_view(nets_now, heads_now, 1'b1);
    fresh = (cycle - limits_cycle) < RuleLag;
    rules[0] = rule(limits, cls, nets_late, heads_late);
    rules[1] = rule(limits, cls, nets_now, heads_now);
    rules[2] = fresh ? rule(limits_before, cls, nets_late, heads_late) : rules[0];
    rules[3] = fresh ? rule(limits_before, cls, nets_now, heads_now) : rules[1];

    pending[index].must_admit = rules[0] != RuleDrop && rules[2] != RuleDrop
        && pending[index].free_late > 0 && !fence_seen && !err.dbe[Index];
    pending[index].may_admit = (rules[1] != RuleDrop || rules[3] != RuleDrop)
        && pending[index].free_now > 0 && !fence_seen;
    net_allowed = rules[1] == RuleReserved || rules[1] == RuleShared
        || rules[3] == RuleReserved || rules[3] == RuleShared;
    head_allowed = rules[0] >= RuleHeadroom || rules[2] >= RuleHeadroom
        || rules[0] == RuleDrop || rules[2] == RuleDrop;

    admitted = dut.admit;
    to_head = dut.charge_headroom;
    pending[index].decided = 1'b1;
    pending[index].admitted = admitted;
    if (admitted && !pending[index].may_admit)
      fail($sformatf(
           "class %0d admitted against the rule (%0d %0d %0d %0d, free %0d)",
           cls,
           rules[0],
           rules[1],
           rules[2],
           rules[3],
           pending[index].free_now
           ));
    if (!admitted && pending[index].must_admit)
      fail($sformatf(
           "class %0d refused against the rule (%0d %0d %0d %0d, free %0d)",
           cls,
           rules[0],
           rules[1],
           rules[2],
           rules[3],
           pending[index].free_late
           ));
    if (admitted && to_head && !head_allowed)
      fail($sformatf("class %0d charged to the headroom against the rule", cls));
    if (admitted && !to_head && !net_allowed)
      fail($sformatf("class %0d charged to the shared pool against the rule", cls));

    if (admitted) begin
      if (to_head) begin
        head_count[cls]++;
        headroom_admits++;
      end else begin
        net_count[cls]++;
      end
    end
  endfunction

  // a free of one class as the unit counts it
  function automatic void uncount(int cls, bit discarded = 1'b0);
    uncount_t entry;
    entry.cls = cls;
    entry.cycle = cycle;
    entry.discarded = discarded;
    entry.from_head = head_count[cls] > 0;
    if (entry.from_head) head_count[cls]--;
    else net_count[cls]--;
    applied.push_back(entry);
  endfunction

  // xoff of the specification on the counts after this cycle, or the lossless
  // marks on a fenced input. The limit is judged on counts in which a free
  // shows XoffFreeLag cycles after the unit lowers its class count, and on the
  // configuration of XoffConfigLag cycles before, which a rise in the slot of
  // an apply may use. The xon point is judged on the counts themselves.
  function automatic void step_xoff();
    bit [NumClasses-1:0] now;
    bit [NumClasses-1:0] lossy;
    int nets[NumClasses];
    int heads[NumClasses];
    limits_t judged;
    limits_recent.push_back(limits);
    while (limits_recent.size() > XoffConfigLag + 1) void'(limits_recent.pop_front());
    judged = limits_recent[0];
    for (int c = 0; c < NumClasses; c++) begin
      nets[c]  = net_count[c];
      heads[c] = head_count[c];
    end
    foreach (applied[index]) begin
      if (applied[index].cycle > cycle - XoffFreeLag) begin
        if (applied[index].from_head) heads[applied[index].cls]++;
        else nets[applied[index].cls]++;
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      bit reached;
      bit low;
      reached = limit_reached(judged, c, nets) && judged.lossless[c];
      reached_model[c] = limits.lossless[c] && reached;
      low = longint'(net_count[c] + head_count[c]) <= xon_point(limits, c, net_count) &&
          head_count[c] == 0;
      xoff_model[c] = limits.lossless[c] && (fence_seen || reached || (xoff_model[c] && !low));
      now[c] = xoff_model[c];
      lossy[c] = !judged.lossless[c] && limit_reached(judged, c, nets);
    end
    lossy_history.push_back(lossy);
    while (lossy_history.size() > 2) void'(lossy_history.pop_front());
    xoff_history.push_back(now);
    while (xoff_history.size() > XoffLag + 1) void'(xoff_history.pop_front());
  endfunction

  function automatic void init_count(int ptr, int count);
    if (!cells.exists(ptr)) fail("testbench init on a free cell");
    cells[ptr].remaining = count;
    cells[ptr].queued = 1'b1;
    refcnt.init_valid = 1'b1;
    refcnt.init_ptr = ptr_t'(ptr);
    refcnt.init_count = refcount_t'(count);
  endfunction

  function automatic void release_cell(int ptr);
    refcnt.release_valid = 1'b1;
    refcnt.release_ptr   = ptr_t'(ptr);
    record_free(ptr, 1'b0);
  endfunction

  // the buffer cell of an admitted cell that the ingress found malformed
  function automatic void discard_cell(int ptr);
    if (cycle - last_discard_cycle < DiscardGap) fail("testbench discards too close");
    last_discard_cycle  = cycle;
    alloc.discard_valid = 1'b1;
    alloc.discard_ptr   = ptr_t'(ptr);
    alloc.discard_class = class_t'(cells[ptr].cls);
    discards++;
    if (refcnt.release_valid) discard_meetings++;
    record_free(ptr, 1'b0, 1'b1);
  endfunction

  function automatic void decrement(int ptr, int amount);
    refcnt.dec_valid = 1'b1;
    refcnt.dec_ptr   = ptr_t'(ptr);
    refcnt.dec_count = refcount_t'(amount);
    cells[ptr].remaining -= amount;
    if (cells[ptr].remaining == 0) record_free(ptr, 1'b1);
  endfunction

  // one copy removed by an output flush
  function automatic void flush_copy(int ptr);
    refcnt.flush_valid = 1'b1;
    refcnt.flush_ptr   = ptr_t'(ptr);
    flushes++;
    if (refcnt.dec_valid && int'(refcnt.dec_ptr) == ptr) same_cell_flushes++;
    cells[ptr].remaining--;
    if (cells[ptr].remaining == 0) record_free(ptr, 1'b1);
  endfunction

  function automatic void inject(int input_index, mem_id_t mem, bit double_flip);
    err.inject_valid = 1'b1;
    err.inject_input = port_t'(input_index);
    err.inject_mem = mem;
    err.inject_double = double_flip;
  endfunction

  // checks on what the unit drove in this cycle
  function automatic void observe();
    int lower;
    int upper;
    bit drop_expected;
    bit drop_either;

    // class counts fall as the unit takes each free
    if (dut.uncount_valid) begin
      int found;
      found = -1;
      foreach (unseen[index]) begin
        if (found < 0 && unseen[index].cls == int'(dut.uncount_class)) found = index;
      end
      if (found < 0) begin
        fail($sformatf("class %0d count lowered without a free", dut.uncount_class));
      end else begin
        unseen.delete(found);
        uncount(int'(dut.uncount_class));
      end
    end
    while (unseen.size() != 0 && unseen[0].cycle < cycle - FreeWindow) begin
      if (!fence_seen) fail($sformatf("free of class %0d never counted", unseen[0].cls));
      void'(unseen.pop_front());
    end
    while (applied.size() != 0 && applied[0].cycle < cycle - RuleLag) void'(applied.pop_front());

    // a discard lowers its class count in this cycle, unless the input is fenced
    if (alloc.discard_valid && !sched.fenced[Index]) uncount(int'(alloc.discard_class), 1'b1);
    if (alloc.discard_valid && dut.rc_free_valid) discard_zero_meetings++;

    // the decision of this cycle's request
    if (alloc.req && pending.size() != 0 && pending[pending.size()-1].cycle == cycle)
      judge(pending.size() - 1);
    if (dut.undo) uncount(int'(dut.answer_class_q));

    drop_expected = 1'b0;
    drop_either   = 1'b0;
    if (alloc.rsp_valid) begin
      request_t entry;
      answers++;
      if (pending.size() == 0 || pending[0].cycle != cycle - AllocLatency) begin
        fail("answer without a request two cycles earlier");
      end else begin
        entry = pending.pop_front();
        last_ok = alloc.rsp_ok;
        last_ptr = int'(alloc.rsp_ptr);
        if (alloc.rsp_ok && !entry.admitted) fail("answer granted after a refusal");
        if (!alloc.rsp_ok && entry.admitted && !fence_seen && !err.dbe[Index])
          fail("admitted cell refused without an error");
        drop_expected = !alloc.rsp_ok && entry.lossless;
        drop_either   = !alloc.rsp_ok && entry.lossless_either;
        if (alloc.rsp_ok) begin
          grants++;
          if (cells.exists(last_ptr))
            fail($sformatf("pointer %0d handed out while in use", last_ptr));
          if (last_free.exists(last_ptr) && entry.cycle - last_free[last_ptr] < SlotCycles)
            fail($sformatf(
                 "pointer %0d reused %0d cycles after its free",
                 last_ptr,
                 entry.cycle - last_free[last_ptr]
                 ));
          if (last_discard.exists(last_ptr) && entry.cycle - last_discard[last_ptr] < DiscardReuse)
            fail($sformatf(
                 "pointer %0d reused %0d cycles after its discard",
                 last_ptr,
                 entry.cycle - last_discard[last_ptr]
                 ));
          cells[last_ptr] = '{cls: entry.cls, remaining: 0, queued: 1'b0};
          use_count[entry.cls]++;
          used_total++;
          waiting.push_back(last_ptr);
        end else begin
          refusals++;
        end
        if (entry.must_admit) forced_admits++;
        if (!entry.may_admit) forced_refusals++;
      end
    end else if (pending.size() != 0 && pending[0].cycle <= cycle - AllocLatency) begin
      fail("request without an answer");
      void'(pending.pop_front());
    end

    if (fence_seen && alloc.rsp_valid && alloc.rsp_ok && cycle > fence_cycle)
      fail("allocation granted after the fence");

    for (int m = 0; m < NumMems; m++) begin
      sbe_seen += int'(err.sbe_count[Index][m]);
      if (err.dbe_mask[Index][m]) dbe_mem_counts[m]++;
    end
    if (err.dbe[Index]) begin
      dbe_seen++;
      dbe_mem_seen = err.dbe_mem[Index];
      dbe_addr_seen = err.dbe_addr[Index];
      dbe_cycle = cycle;
      if (!fence_seen) begin
        fence_seen  = 1'b1;
        fence_cycle = cycle;
      end
    end
    if (fence_seen && cycle > fence_cycle) begin
      if (!sched.fenced[Index] || !ecc_link.fenced) fail("fence not shown");
    end
    if (!fence_seen && (sched.fenced[Index] || ecc_link.fenced)) fail("fence without an error");
    if (fence_seen && dut.push_valid) push_seen_fenced = 1'b1;

    if (ecc_link.inject_valid) begin
      next_inject_seen++;
      next_inject_double_seen = ecc_link.inject_double;
    end

    // lossless drop events
    if (stats.lossless_drop[Index] != drop_expected && !drop_either)
      fail($sformatf(
           "lossless drop event %0d, expected %0d", stats.lossless_drop[Index], drop_expected));
    if (stats.lossless_drop[Index]) lossless_drops++;

    // xoff matches the specification as it stood in the last slot
    if (xoff_history.size() != 0) begin
      for (int c = 0; c < NumClasses; c++) begin
        bit seen_high;
        bit seen_low;
        seen_high = 1'b0;
        seen_low  = 1'b0;
        foreach (xoff_history[index]) begin
          if (xoff_history[index][c]) seen_high = 1'b1;
          else seen_low = 1'b1;
        end
        if ((xoff[c] && !seen_high) || (!xoff[c] && !seen_low))
          fail($sformatf("xoff[%0d] %0d against the specification", c, xoff[c]));
      end
    end
    // an admission that brings a lossless class to its limit raises xoff in
    // the next cycle, while the configuration is settled
    if (!fence_seen && !err.dbe[Index] && cycle - limits_cycle > Settle
        && cycle - reset_end_cycle > Settle) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (reached_model[c] && !xoff[c])
          fail($sformatf("xoff[%0d] low in the cycle after the class reached its limit", c));
        if (reached_model[c] && !reached_before[c]) prompt_rises++;
      end
    end
    reached_before = reached_model;

    // The limit bits for the input-side mark show in cycle t the limit of cycle t - 1, which is
    // xoff for a lossless class and for a lossy class the limit on the counts of the xoff model
    // taken in cycle t - 2. A fenced input does not dequeue, so its bits are not checked.
    if (lossy_history.size() == 2 && !fence_seen && !err.dbe[Index] &&
        cycle - reset_end_cycle > 4) begin
      bit [NumClasses-1:0] expected;
      expected = xoff_last | lossy_history[0];
      if (limit.at_limit != expected)
        fail($sformatf("at_limit %b, expected %b", limit.at_limit, expected));
      limit_checks++;
      if ((limit.at_limit & ~xoff_last) != '0) lossy_limit_cycles++;
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (xoff[c] && !xoff_last[c]) xoff_rises++;
      if (!xoff[c] && xoff_last[c]) xoff_falls++;
    end
    xoff_last = xoff;
    step_xoff();

    // frees from the count pipeline match the model
    if (dut.rc_free_valid) zero_frees++;
    if (dut.rc_free_valid) begin
      bit found;
      found = 1'b0;
      foreach (recent[index]) begin
        if (!found && recent[index].from_count && !recent[index].seen &&
            recent[index].ptr == int'(dut.rc_free_ptr)) begin
          recent[index].seen = 1'b1;
          found = 1'b1;
        end
      end
      if (!found && !fence_seen)
        fail($sformatf("count of pointer %0d reached zero against the model", dut.rc_free_ptr));
    end

    // buffer use lags the model by the requests and frees in flight
    lower = used_total;
    upper = used_total + pending.size();
    foreach (recent[index]) begin
      if (recent[index].discarded ? recent[index].cycle == cycle :
          recent[index].cycle >= cycle - FreeWindow) begin
        upper++;
      end
    end
    if (!fence_seen && (int'(stats.buf_used[Index]) < lower || int'(stats.buf_used[Index]) > upper))
      fail($sformatf("BUF_USED %0d outside %0d..%0d", stats.buf_used[Index], lower, upper));

    while (recent.size() != 0 && recent[0].cycle < cycle - SlotCycles - ReturnWindow - 1) begin
      if (recent[0].from_count && !recent[0].seen && !fence_seen)
        fail($sformatf("count of pointer %0d never reached zero", recent[0].ptr));
      void'(recent.pop_front());
    end
  endfunction

  // stimulus changes at the falling edge, results are taken at the rising edge
  task automatic tick();
    @(negedge clk);
    cycle++;
    drive_idle();
  endtask

  always @(posedge clk) begin
    if (rst_n) observe();
    else if (xoff != '0) fail("xoff high in reset");
  end

  task automatic wait_cycles(int count);
    repeat (count) tick();
  endtask

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    wait_cycles(length);
    reset_model();
    rst_n = 1'b1;
    wait_cycles(ResetSettle);
    if (stats.buf_used[Index] != '0) fail("BUF_USED not zero after reset");
    if (sched.fenced[Index] || ecc_link.fenced) fail("fence survived reset");
  endtask

  task automatic quiet(int count);
    wait_cycles(count);
    if (pending.size() != 0) fail("answers still pending");
  endtask

  // one request and its answer
  task automatic allocate(int cls, output bit ok, output int ptr);
    while (cycle - last_request < SlotCycles) tick();
    request(cls);
    wait_cycles(AllocLatency + 1);
    ok  = last_ok;
    ptr = last_ptr;
  endtask

  // Random traffic. A cell is queued one slot or more after its allocation and
  // served by decrements of its count. Dense mode issues count operations in
  // any cycle, mostly on recently touched cells, to cover every forwarding
  // distance of the count pipeline.
  task automatic random_traffic(int cycles, int request_pct, int release_pct, int service_pct,
                                int dense, int reset_at, int mode);
    int flush_phase;
    int flushed_ptr;
    bit flushed_in_slot;
    flush_phase = 0;
    flushed_ptr = -1;
    flushed_in_slot = 1'b0;
    for (int step = 0; step < cycles; step++) begin
      bit busy;
      tick();
      if (step == reset_at) begin
        $display("reset in mid-operation at cycle %0d", cycle);
        apply_reset(3);
        continue;
      end
      busy = 1'b0;
      if (slot.phase == '0) begin
        flush_phase = rand_below(SlotCycles);
        flushed_in_slot = 1'b0;
        // limits change at a slot start under traffic
        if (rand_below(256) == 0) random_limits(mode);
      end

      if (cycle - last_request >= SlotCycles && rand_below(100) < request_pct) begin
        int cls;
        cls = (rand_below(4) == 0) ? 0 : rand_below(NumClasses);
        request(cls);
      end

      if (dense != 0 ? rand_below(3) == 0 : slot.phase == phase_t'(PhEnqueue)) begin
        if (waiting.size() != 0) begin
          int ptr;
          ptr = waiting.pop_front();
          if (rand_below(100) < release_pct) begin
            release_cell(ptr);
          end else begin
            init_count(ptr, 1 + rand_below(6));
            queued.push_back(ptr);
          end
          busy = 1'b1;
        end
      end

      if (!busy && (dense != 0 ? rand_below(2) == 0 : slot.phase == phase_t'(PhDequeue))) begin
        if (queued.size() != 0 && rand_below(100) < service_pct) begin
          int index;
          int ptr;
          int amount;
          if (dense != 0 && queued.size() > 4) index = queued.size() - 1 - rand_below(3);
          else index = rand_below(queued.size());
          // the cell whose copy was flushed earlier in this slot
          if (flushed_in_slot && rand_below(3) == 0) begin
            foreach (queued[position]) if (queued[position] == flushed_ptr) index = position;
          end
          ptr = queued[index];
          amount = (rand_below(2) == 0) ? cells[ptr].remaining :
              1 + rand_below(cells[ptr].remaining);
          decrement(ptr, amount);
          if (!cells.exists(ptr)) queued.delete(index);
        end
      end

      // a release may meet a count free in one cycle
      if (dense != 0 && !refcnt.release_valid && waiting.size() > 2 && rand_below(8) == 0) begin
        release_cell(waiting.pop_front());
      end

      // a discard in any cycle, which may meet a release and a count free
      if (cycle - last_discard_cycle >= DiscardGap && waiting.size() != 0 && rand_below(
              refcnt.release_valid ? 2 : dense != 0 ? 3 : 6
          ) == 0) begin
        discard_cell(waiting.pop_back());
      end

      // At most one flush copy per slot. In dense mode it keeps to cycles
      // without a count operation, because the count operations there already
      // ignore the phase plan.
      if (!flushed_in_slot && queued.size() != 0 && rand_below(
              3
          ) != 0 && (dense != 0 ? !refcnt.dec_valid && !refcnt.init_valid :
                     slot.phase == phase_t'(flush_phase))) begin
        int index;
        index = rand_below(queued.size());
        if (refcnt.dec_valid && rand_below(2) == 0) begin
          foreach (queued[position]) if (queued[position] == int'(refcnt.dec_ptr)) index = position;
        end
        flushed_ptr = queued[index];
        flush_copy(flushed_ptr);
        flushed_in_slot = 1'b1;
        if (!cells.exists(flushed_ptr)) queued.delete(index);
      end
    end
  endtask

  // serve every cell and check that the whole buffer can be handed out again
  task automatic drain_and_sweep();
    int seen[int];
    bit ok;
    int ptr;

    quiet(AllocLatency + 1);
    while (waiting.size() != 0 || queued.size() != 0) begin
      tick();
      if (waiting.size() != 0) release_cell(waiting.pop_front());
      else if (queued.size() != 0) begin
        ptr = queued.pop_front();
        decrement(ptr, cells[ptr].remaining);
      end
    end
    quiet(SlotCycles + ReturnWindow + FreeWindow);
    if (used_total != 0) fail("model not empty after the drain");
    if (stats.buf_used[Index] != '0)
      fail($sformatf("BUF_USED %0d after the drain", stats.buf_used[Index]));

    set_fill_limits();
    quiet(4);
    for (int index = 0; index < Cells; index++) begin
      allocate(index % NumClasses, ok, ptr);
      if (!ok) begin
        fail($sformatf("sweep refused after %0d cells", index));
        break;
      end
      if (seen.exists(ptr)) fail($sformatf("sweep pointer %0d twice", ptr));
      seen[ptr] = 1;
    end
    allocate(0, ok, ptr);
    if (ok) fail("allocation beyond the buffer size");
    if (int'(stats.buf_used[Index]) != Cells) fail("BUF_USED not full after the sweep");
    foreach (seen[key]) begin
      tick();
      release_cell(key);
    end
    waiting.delete();
    quiet(SlotCycles + ReturnWindow + FreeWindow);
    if (stats.buf_used[Index] != '0) fail("BUF_USED not zero after the sweep");
  endtask

  // every cell reachable through the reserved minimums alone
  function automatic void set_fill_limits();
    int values[NumClasses];
    for (int c = 0; c < NumClasses; c++) values[c] = Cells / NumClasses;
    set_reserved(values);
  endfunction

  // a directed case starts from reset with the fill limits or with no
  // reserved minimum at all
  task automatic start_case(string title, bit fill);
    int zero[NumClasses];
    $display("%s", title);
    apply_reset(4);
    if (fill) begin
      set_fill_limits();
    end else begin
      for (int c = 0; c < NumClasses; c++) zero[c] = 0;
      set_reserved(zero);
    end
    quiet(4);
  endtask

  // a flush case starts with cells of classes 0 up, out of the waiting list
  task automatic start_with_cells(string title, int count, output int ptrs[$]);
    bit ok;
    int ptr;
    start_case(title, 1'b1);
    ptrs.delete();
    for (int index = 0; index < count; index++) begin
      allocate(index, ok, ptr);
      if (!ok) fail($sformatf("%s: allocation refused", title));
      ptrs.push_back(ptr);
    end
    waiting.delete();
  endtask

  // an error case starts with two cells of neighbouring classes and no
  // reserved minimum
  task automatic start_with_two(string title, int cls, output int first, output int second);
    bit ok;
    start_case(title, 1'b0);
    allocate(cls, ok, first);
    allocate(cls + 1, ok, second);
  endtask

  // one corrected next-pointer word reported by the link in each cycle
  task automatic link_corrections(int cycles);
    repeat (cycles) begin
      tick();
      ecc_link.sbe_count = 1;
    end
  endtask

  // a service decrement and a flush decrement in one cycle
  task automatic serve_and_flush(int served, int count, int flushed);
    while (slot.phase != phase_t'(PhDequeue)) tick();
    decrement(served, count);
    flush_copy(flushed);
    quiet(Settle);
  endtask

  // a freed pointer passes a free-list word injected for one input
  task automatic release_injected(int input_index, bit double_flip, int ptr);
    tick();
    inject(input_index, MemFreeList, double_flip);
    tick();
    release_cell(ptr);
    quiet(SlotCycles + ReturnWindow);
  endtask

  // Reserved minimums by mode, and random alpha, headroom, hysteresis and
  // lossless marks. A lossless class always has a reserved minimum, as the
  // register block refuses any other apply.
  function automatic void random_limits(int mode);
    limits_t next;
    for (int c = 0; c < NumClasses; c++) begin
      case (mode)
        0: next.reserved[c] = Cells / 64;
        1: next.reserved[c] = rand_below(Cells / 6 + 1);
        2:
        next.reserved[c] = (c == 0) ?
            Cells - Cells / 8 : (c == 1) ? Cells / 4 : rand_below(Cells / 4);
        default: next.reserved[c] = (c < 2) ? Cells / 8 : 0;
      endcase
      case (rand_below(
          4
      ))
        0: next.alpha[c] = 0;
        1: next.alpha[c] = AlphaBias;
        2: next.alpha[c] = AlphaBias + 3;
        default: next.alpha[c] = rand_below(16);
      endcase
      next.lossless[c] = next.reserved[c] > 0 && rand_below(3) == 0;
      next.headroom[c] = rand_below(Cells / 32 + 2);
    end
    next.hysteresis = rand_below(Cells / 16 + 2);
    drive_limits(next);
  endfunction

  // cells one class can hold from an empty buffer, from the specification:
  // the reserved minimum, every s with 64 x s < (P - s) x 2^alpha, and the
  // headroom of a lossless class, all within the buffer
  function automatic int shared_fill(int pool, int alpha);
    longint scaled;
    longint divisor;
    if (pool <= 0) return 0;
    scaled  = longint'(pool) << alpha;
    divisor = 64 + (longint'(1) << alpha);
    return int'((scaled + divisor - 1) / divisor);
  endfunction

  // the use at or below which xoff falls while one class drains, headroom first
  function automatic bit drained_below_xon(int use_now, int reserved, int pool, int limit_cells,
                                           int alpha, int hysteresis);
    longint net;
    longint shared_now;
    longint free_cells;
    longint point;
    net = (use_now < limit_cells) ? use_now : limit_cells;
    shared_now = (net > reserved) ? net - reserved : 0;
    free_cells = (pool > shared_now) ? pool - shared_now : 0;
    point = reserved + ((free_cells << alpha) >> 6) - hysteresis;
    if (point < reserved / 2) point = reserved / 2;
    // the limit still reached, or a headroom cell still charged, holds xoff
    if (net >= reserved && 64 * shared_now >= (free_cells << alpha)) return 1'b0;
    if (use_now > limit_cells) return 1'b0;
    return use_now <= point;
  endfunction

  function automatic limits_t quiet_limits();
    limits_t next;
    for (int c = 0; c < NumClasses; c++) begin
      next.reserved[c] = 0;
      next.headroom[c] = 0;
      next.alpha[c] = AlphaBias;
      next.lossless[c] = 1'b0;
    end
    next.hysteresis = 0;
    return next;
  endfunction

  // One class fills an empty buffer until it is refused three times, then
  // drains one cell at a time. The admitted count, the xoff rise and the xon
  // point are checked against the closed forms above.
  task automatic limit_case(int cls, int reserved, int alpha, bit lossless, int headroom,
                            int hysteresis);
    limits_t next;
    int pool;
    int fill;
    int expected;
    int rise_at;
    int admitted;
    int refused;
    int drops_before;
    int fanout_ptr;
    int held[$];
    bit ok;
    bit xoff_expected;
    bit fell;
    int ptr;

    $display(
        "limit case: class %0d reserved %0d alpha %0d lossless %0d headroom %0d hysteresis %0d",
        cls, reserved, alpha, lossless, headroom, hysteresis);
    apply_reset(4);
    next = quiet_limits();
    next.reserved[cls] = reserved;
    next.alpha[cls] = alpha;
    next.lossless[cls] = lossless;
    next.headroom[cls] = headroom;
    next.hysteresis = hysteresis;
    drive_limits(next);
    quiet(Settle);

    pool = Cells - reserved - (lossless ? headroom : 0);
    if (pool < 0) pool = 0;
    fill = shared_fill(pool, alpha);
    rise_at = reserved + fill;
    expected = rise_at + (lossless ? headroom : 0);
    if (expected > Cells) expected = Cells;

    admitted = 0;
    refused = 0;
    fanout_ptr = -1;
    drops_before = lossless_drops;
    while (refused < 3 && admitted <= Cells) begin
      allocate(cls, ok, ptr);
      if (ok) begin
        admitted++;
        held.push_back(ptr);
        void'(waiting.pop_back());
        // a fanout-8 cell arriving at the threshold while xoff is high
        if (lossless && admitted == rise_at + 1) begin
          tick();
          init_count(ptr, 8);
          fanout_ptr = ptr;
        end
      end else begin
        refused++;
      end
      quiet(XoffLag + 2);
      xoff_expected = lossless && admitted >= rise_at;
      if (xoff[cls] != xoff_expected)
        fail($sformatf("xoff %0d after %0d cells, expected %0d", xoff[cls], admitted, xoff_expected
             ));
    end
    if (admitted != expected)
      fail($sformatf("class %0d took %0d cells, expected %0d", cls, admitted, expected));
    if (lossless_drops - drops_before != (lossless ? 3 : 0))
      fail($sformatf("%0d lossless drop events for 3 refusals", lossless_drops - drops_before));

    // drain, the fanout-8 cell last
    fell = !xoff[cls];
    while (held.size() != 0) begin
      int use_now;
      ptr = held.pop_front();
      if (ptr == fanout_ptr) begin
        held.push_back(ptr);
        if (held.size() == 1) begin
          tick();
          decrement(ptr, 5);
          quiet(SlotCycles);
          tick();
          decrement(ptr, 3);
          void'(held.pop_front());
        end else begin
          continue;
        end
      end else begin
        tick();
        release_cell(ptr);
      end
      quiet(FreeWindow + XoffLag + 2);
      use_now = held.size();
      if (lossless && !fell) begin
        fell = drained_below_xon(use_now, reserved, pool, rise_at, alpha, hysteresis);
      end
      xoff_expected = lossless && !fell;
      if (xoff[cls] != xoff_expected)
        fail($sformatf(
             "xoff %0d at use %0d while draining, expected %0d", xoff[cls], use_now, xoff_expected
             ));
    end
    quiet(SlotCycles + ReturnWindow);
    if (stats.buf_used[Index] != '0) fail("BUF_USED not zero after the limit case");
  endtask

  // A lossy flood takes the whole shared pool. A lossless class then reaches
  // its limit at its reserved minimum, fills its headroom, loses cells, and
  // drains. With no free pool its xon point is half its reserved minimum.
  task automatic flood_case();
    limits_t next;
    int flood[$];
    int lossless_held[$];
    int nets[NumClasses];
    int reserved;
    int headroom;
    int admitted;
    int drops_before;
    bit ok;
    bit xoff_expected;
    int ptr;

    $display("lossless class under a lossy flood");
    apply_reset(4);
    reserved = Cells / 8;
    headroom = Cells / 16;
    next = quiet_limits();
    next.alpha[0] = 15;
    next.alpha[2] = 15;
    next.reserved[1] = reserved;
    next.headroom[1] = headroom;
    next.lossless[1] = 1'b1;
    next.hysteresis = reserved;
    drive_limits(next);
    quiet(Settle);

    // two lossy classes until both are refused
    for (int cls = 0; cls <= 2; cls += 2) begin
      ok = 1'b1;
      while (ok) begin
        allocate(cls, ok, ptr);
        if (ok) begin
          flood.push_back(ptr);
          void'(waiting.pop_back());
        end
      end
    end
    quiet(Settle);
    for (int c = 0; c < NumClasses; c++) nets[c] = net_count[c];
    if (free_pool(limits, nets) != 0) fail("flood left a free pool");

    admitted = 0;
    drops_before = lossless_drops;
    for (int attempt = 0; attempt < reserved + headroom + 2; attempt++) begin
      allocate(1, ok, ptr);
      if (ok) begin
        admitted++;
        lossless_held.push_back(ptr);
        void'(waiting.pop_back());
      end
      quiet(XoffLag + 2);
      if (xoff[1] != (admitted >= reserved))
        fail($sformatf("flood: xoff %0d after %0d lossless cells", xoff[1], admitted));
    end
    if (admitted != reserved + headroom)
      fail($sformatf("flood: %0d lossless cells taken, expected %0d", admitted, reserved + headroom
           ));
    if (lossless_drops - drops_before != 2) fail("flood: lossless drops not reported");

    // drain the lossless class to zero under the flood
    while (lossless_held.size() != 0) begin
      tick();
      release_cell(lossless_held.pop_front());
      quiet(FreeWindow + XoffLag + 2);
      xoff_expected = lossless_held.size() > reserved / 2;
      if (xoff[1] != xoff_expected)
        fail($sformatf("flood: xoff %0d at use %0d", xoff[1], lossless_held.size()));
    end
    if (xoff[0] || xoff[2]) fail("flood: xoff raised for a lossy class");

    foreach (flood[index]) begin
      tick();
      release_cell(flood[index]);
    end
    quiet(SlotCycles + ReturnWindow + FreeWindow);
    if (stats.buf_used[Index] != '0) fail("BUF_USED not zero after the flood");
  endtask

  // cells of one class held out of the waiting list, for a number of
  // requests or, with none given, until one is refused
  task automatic hold_cells(int cls, int attempts, ref int held[$]);
    bit ok;
    int ptr;
    for (int attempt = 0; attempts == 0 || attempt < attempts; attempt++) begin
      allocate(cls, ok, ptr);
      if (ok) begin
        held.push_back(ptr);
        void'(waiting.pop_back());
      end else if (attempts == 0) begin
        break;
      end
    end
  endtask

  // class 4 changes its mode at a slot start and four requests follow
  task automatic change_mode(ref limits_t next, input bit lossless, input int alpha,
                             ref int held[$]);
    while (slot.phase != '0) tick();
    next.lossless[4] = lossless;
    next.alpha[4] = alpha;
    drive_limits(next);
    hold_cells(4, 4, held);
  endtask

  // A lossless class holding headroom cells turns lossy and back at slot
  // starts. No cell changes its charge, xoff falls within a slot, and every
  // decision follows the rule of the configuration of its cycle.
  task automatic mode_change_case();
    limits_t next;
    int held[$];
    bit ok;
    int ptr;

    $display("mode changes with headroom cells held");
    apply_reset(4);
    next = quiet_limits();
    next.reserved[4] = Cells / 16;
    next.headroom[4] = Cells / 16;
    next.lossless[4] = 1'b1;
    next.hysteresis = 1;
    drive_limits(next);
    quiet(Settle);
    hold_cells(4, 0, held);
    quiet(Settle);
    if (head_count[4] != Cells / 16) fail("mode change: headroom not filled");
    if (!xoff[4]) fail("mode change: xoff low with the headroom full");

    // lossy, with a larger alpha, under requests
    change_mode(next, 1'b0, AlphaBias + 3, held);
    quiet(XoffLag + 2);
    if (xoff[4]) fail("mode change: xoff high for a lossy class");
    if (head_count[4] != Cells / 16) fail("mode change: headroom charge moved");

    // free half, then lossless again
    for (int index = 0; index < Cells / 32 + 1; index++) begin
      tick();
      release_cell(held.pop_back());
    end
    quiet(FreeWindow + Settle);
    change_mode(next, 1'b1, AlphaBias, held);
    quiet(Settle);
    while (held.size() != 0) begin
      tick();
      release_cell(held.pop_front());
    end
    quiet(SlotCycles + ReturnWindow + FreeWindow);
    if (net_count[4] != 0 || head_count[4] != 0) fail("mode change: model counts left over");
    if (stats.buf_used[Index] != '0) fail("BUF_USED not zero after the mode changes");
    allocate(4, ok, ptr);
    if (!ok) fail("mode change: class refused in an empty buffer");
    tick();
    release_cell(waiting.pop_back());
    quiet(SlotCycles + ReturnWindow + FreeWindow);
  endtask

  // flush decrements beside service decrements
  task automatic flush_cases();
    int ptrs[$];
    int zeros_before;

    start_with_cells("flush decrements", 6, ptrs);
    zeros_before = zero_frees;

    // counts of 3, 2, 1, 2 and 4
    while (slot.phase != phase_t'(PhEnqueue)) tick();
    init_count(ptrs[0], 3);
    for (int index = 1; index < 5; index++) begin
      wait_cycles(SlotCycles);
      init_count(ptrs[index], (index == 4) ? 4 : (index == 2) ? 1 : 2);
    end
    quiet(Settle);

    // a service and a flush decrement of one cell in one cycle free it once
    serve_and_flush(ptrs[0], 2, ptrs[0]);

    // the same in one slot, the flush first
    while (slot.phase != '0) tick();
    flush_copy(ptrs[1]);
    while (slot.phase != phase_t'(PhDequeue)) tick();
    decrement(ptrs[1], 1);
    quiet(Settle);

    // a service decrement and a flush decrement of another cell in one cycle
    serve_and_flush(ptrs[3], 2, ptrs[2]);

    // a multicast cell of fanout 4 served on one output, then on two, and
    // its last copy flushed, the flush meeting an init in its cycle
    while (slot.phase != phase_t'(PhDequeue)) tick();
    decrement(ptrs[4], 1);
    quiet(Settle);
    while (slot.phase != phase_t'(PhDequeue)) tick();
    decrement(ptrs[4], 2);
    quiet(Settle);
    if (zero_frees - zeros_before != 4) fail("flush: cell freed before its last copy");
    while (slot.phase != phase_t'(PhEnqueue)) tick();
    flush_copy(ptrs[4]);
    init_count(ptrs[5], 1);
    quiet(Settle);
    tick();
    flush_copy(ptrs[5]);
    quiet(SlotCycles + ReturnWindow + FreeWindow);

    if (zero_frees - zeros_before != 6)
      fail($sformatf("flush: %0d cells freed, expected 6", zero_frees - zeros_before));
    if (cells.size() != 0 || stats.buf_used[Index] != '0) fail("flush: cells left in the buffer");
  endtask

  // corrected count words read by a service and a flush decrement in one
  // cycle are both reported, and a word read twice is reported once
  task automatic flush_count_errors();
    int ptrs[$];
    int sbe_before;

    start_with_cells("flush decrements of corrected count words", 3, ptrs);

    for (int index = 0; index < 3; index++) begin
      while (slot.phase != phase_t'(PhEnqueue)) tick();
      inject(Index, MemRefCount, 1'b0);
      tick();
      while (slot.phase != phase_t'(PhEnqueue)) tick();
      init_count(ptrs[index], 3);
      quiet(Settle);
    end

    // two corrupted words, one decrement each in one cycle
    sbe_before = sbe_seen;
    serve_and_flush(ptrs[0], 1, ptrs[1]);
    if (sbe_seen != sbe_before + 2)
      fail($sformatf("%0d corrections for two corrupted words", sbe_seen - sbe_before));

    // one corrupted word hit by both, corrected once
    sbe_before = sbe_seen;
    serve_and_flush(ptrs[2], 1, ptrs[2]);
    if (sbe_seen != sbe_before + 1)
      fail($sformatf("%0d corrections for one corrupted word", sbe_seen - sbe_before));

    // the corrected words are clean again
    sbe_before = sbe_seen;
    for (int index = 0; index < 3; index++) begin
      while (slot.phase != phase_t'(PhDequeue)) tick();
      decrement(ptrs[index], cells[ptrs[index]].remaining);
      tick();
    end
    quiet(SlotCycles + ReturnWindow + FreeWindow);
    if (sbe_seen != sbe_before) fail("correction reported for a rewritten count word");
    if (dbe_seen != 0 || fence_seen) fail("flush errors: uncorrectable error without cause");
    if (stats.buf_used[Index] != '0) fail("BUF_USED not zero after the flush errors");
  endtask

  // every admission rule at its edges
  task automatic limit_cases();
    int quarter;
    quarter = Cells / 16;
    limit_case(0, quarter, 0, 1'b0, 0, 0);
    limit_case(1, quarter, AlphaBias, 1'b0, 0, 0);
    limit_case(2, quarter, AlphaBias + 3, 1'b0, 0, 0);
    limit_case(3, 1, 15, 1'b0, 0, 0);
    limit_case(4, quarter, AlphaBias, 1'b1, quarter, Cells / 32);
    limit_case(5, quarter, AlphaBias + 3, 1'b1, quarter / 2 + 1, 1);
    limit_case(6, Cells / 4, 0, 1'b1, 2, Cells);
    flood_case();
    mode_change_case();
    flush_cases();
    flush_count_errors();
  endtask

  // a count written with a double-bit flip, then decremented so that the flip is read
  task automatic flipped_count_decrement(int ptr);
    tick();
    inject(Index, MemRefCount, 1'b1);
    tick();
    init_count(ptr, 2);
    quiet(6);
    tick();
    decrement(ptr, 1);
  endtask

  // every cell allocated, then every class allowed to take any freed cell
  task automatic fill_and_open(string label, ref int held[$]);
    int reserved_all[NumClasses];
    bit ok;
    int ptr;

    for (int index = 0; index < Cells; index++) begin
      allocate(index % NumClasses, ok, ptr);
      if (!ok) fail({label, ": fill refused"});
      held.push_back(ptr);
    end
    for (int c = 0; c < NumClasses; c++) reserved_all[c] = Cells;
    set_reserved(reserved_all);
  endtask

  // single and double errors in the free list
  task automatic free_list_errors();
    int held[$];
    bit ok;
    int ptr;
    int sbe_before;
    int used_before;

    start_case("free list errors", 1'b1);
    fill_and_open("free list errors", held);

    // an injection for another input leaves this one alone
    release_injected((Index + 1) % NumPorts, 1'b1, held[3]);
    release_injected(Index, 1'b0, held[5]);
    tick();
    release_cell(held[9]);
    quiet(SlotCycles + ReturnWindow);

    sbe_before = sbe_seen;
    allocate(1, ok, ptr);
    if (!ok || ptr != held[3])
      fail($sformatf("first recycled pointer %0d, expected %0d", ptr, held[3]));
    quiet(4);
    if (sbe_seen != sbe_before) fail("error on a word injected for another input");
    allocate(2, ok, ptr);
    if (!ok || ptr != held[5]) fail($sformatf("corrected pointer %0d, expected %0d", ptr, held[5]));
    quiet(4);
    if (sbe_seen != sbe_before + 1) fail("single-bit error not reported once");
    allocate(3, ok, ptr);
    if (!ok || ptr != held[9]) fail("pointer after a corrected one");
    if (dbe_seen != 0 || fence_seen) fail("uncorrectable error without cause");

    release_injected(Index, 1'b1, held[11]);
    allocate(4, ok, ptr);
    quiet(2);
    if (ok) fail("allocation granted from a word with a double-bit error");
    if (int'(stats.buf_used[Index]) != used_total)
      fail($sformatf(
           "BUF_USED %0d after a refused pop, expected %0d", stats.buf_used[Index], used_total));
    if (dbe_seen != 1 || dbe_mem_seen != MemFreeList || int'(dbe_addr_seen) != 3)
      fail($sformatf(
           "free list error report %0d mem %0d addr %0d", dbe_seen, dbe_mem_seen, dbe_addr_seen));
    check_fenced();
  endtask

  // after the fence nothing is granted or freed
  task automatic check_fenced();
    bit ok;
    int ptr;
    int used_before;
    if (!sched.fenced[Index] || !ecc_link.fenced) fail("fence not raised");
    quiet(FreeWindow);
    used_before = int'(stats.buf_used[Index]);
    for (int index = 0; index < 4; index++) begin
      allocate(0, ok, ptr);
      if (ok) fail("allocation granted while fenced");
    end
    foreach (cells[key]) begin
      if (!cells[key].queued) begin
        tick();
        release_cell(key);
        break;
      end
    end
    quiet(SlotCycles + ReturnWindow + FreeWindow);
    if (push_seen_fenced) fail("free list push while fenced");
    if (int'(stats.buf_used[Index]) != used_before) fail("buffer freed while fenced");
    if (!sched.fenced[Index] || !ecc_link.fenced) fail("fence dropped");
  endtask

  // single and double errors in the reference counts
  task automatic count_errors();
    int first;
    int second;
    int sbe_before;
    int used_before;

    start_with_two("reference count errors", 5, first, second);
    void'(waiting.pop_front());
    void'(waiting.pop_front());

    tick();
    init_count(first, 3);
    quiet(6);
    tick();
    inject(Index, MemRefCount, 1'b0);
    tick();
    decrement(first, 1);
    quiet(6);
    // link reports overlap the count report
    sbe_before = sbe_seen;
    tick();
    decrement(first, 1);
    ecc_link.sbe_count = 1;
    link_corrections(7);
    quiet(16);
    if (sbe_seen != sbe_before + 9) fail("count single-bit error not reported once");
    used_before = int'(stats.buf_used[Index]);
    tick();
    decrement(first, 1);
    quiet(FreeWindow + 2);
    if (int'(stats.buf_used[Index]) != used_before - 1)
      fail("corrected count did not free its cell");

    flipped_count_decrement(second);
    quiet(8);
    if (dbe_seen != 1 || dbe_mem_seen != MemRefCount || int'(dbe_addr_seen) != second)
      fail($sformatf(
           "count error report %0d mem %0d addr %0d", dbe_seen, dbe_mem_seen, dbe_addr_seen));
    cells[second].queued = 1'b0;
    check_fenced();
  endtask

  // next-pointer reports arrive through the link
  task automatic next_pointer_errors();
    int first;
    int second;
    int sbe_before;

    start_with_two("next pointer errors", 1, first, second);

    tick();
    inject(Index, MemNextPtr, 1'b1);
    tick();
    inject((Index + 1) % NumPorts, MemNextPtr, 1'b0);
    quiet(4);
    if (next_inject_seen != 1 || !next_inject_double_seen)
      fail("next-pointer injection not passed on once");
    tick();
    inject(Index, MemNextPtr, 1'b0);
    quiet(4);
    if (next_inject_seen != 2 || next_inject_double_seen) fail("single next-pointer injection");

    sbe_before = sbe_seen;
    link_corrections(3);
    quiet(8);
    if (sbe_seen != sbe_before + 3) fail("back-to-back corrected errors lost");
    if (fence_seen) fail("fence after corrected errors");

    // a pointer on its way back when the fence rises stays out
    tick();
    release_cell(waiting.pop_front());
    wait_cycles(3);
    sbe_before = sbe_seen;
    tick();
    ecc_link.sbe_count = 1;
    ecc_link.dbe = 1'b1;
    ecc_link.dbe_addr = ptr_t'(Cells - 3);
    quiet(6);
    if (sbe_seen != sbe_before + 1) fail("corrected error beside an uncorrectable one lost");
    if (dbe_seen != 1 || dbe_mem_seen != MemNextPtr || int'(dbe_addr_seen) != Cells - 3)
      fail("next-pointer error report");
    check_fenced();
  endtask

  // A next-pointer error is reported by the link in the cycle in which the
  // unit finds its own error. The unit's decoder flags only set the time.
  task automatic link_error_beside(bit count_error, int addr);
    int waited;
    waited = 0;
    #1;
    while (!(count_error ? dut.rc_double_error : dut.pop_double_error)) begin
      if (waited++ > 2 * SlotCycles) begin
        fail("two memories: the injected word was never read");
        return;
      end
      tick();
      #1;
    end
    ecc_link.dbe = 1'b1;
    ecc_link.dbe_addr = ptr_t'(addr);
  endtask

  // one uncorrectable report for each of two memories, the record of the first
  function automatic void expect_two_reports(string label, mem_id_t first_mem, mem_id_t other_mem,
                                             int addr);
    for (int m = 0; m < NumMems; m++) begin
      int expected;
      expected = (m == int'(first_mem) || m == int'(other_mem)) ? 1 : 0;
      if (dbe_mem_counts[m] != expected)
        fail($sformatf(
             "%s: %0d uncorrectable reports for memory %0d, expected %0d",
             label,
             dbe_mem_counts[m],
             m,
             expected
             ));
    end
    if (dbe_seen != 1 || dbe_mem_seen != first_mem || int'(dbe_addr_seen) != addr)
      fail($sformatf(
           "%s: error record %0d mem %0d addr %0d, expected mem %0d addr %0d",
           label,
           dbe_seen,
           dbe_mem_seen,
           dbe_addr_seen,
           first_mem,
           addr
           ));
  endfunction

  // double-bit errors found by two memories of the input in one cycle
  task automatic two_memory_errors();
    int held[$];
    int first;
    int second;

    // a recycled free-list word beside a next-pointer read
    start_case("double-bit errors in two memories", 1'b1);
    fill_and_open("two memories", held);
    release_injected(Index, 1'b1, held[6]);
    while (cycle - last_request < SlotCycles) tick();
    request(2);
    link_error_beside(1'b0, Cells - 2);
    quiet(AllocLatency + 4);
    expect_two_reports("free list and next pointers", MemFreeList, MemNextPtr, 0);
    check_fenced();

    // a reference count beside a next-pointer read
    start_with_two("double-bit errors in two memories, counts", 3, first, second);
    void'(waiting.pop_front());
    void'(waiting.pop_front());
    flipped_count_decrement(second);
    link_error_beside(1'b1, Cells - 4);
    quiet(8);
    expect_two_reports("reference counts and next pointers", MemRefCount, MemNextPtr, second);
    cells[second].queued = 1'b0;
    check_fenced();
  endtask

  // pointers pushed back to the free list over a number of cycles
  task automatic collect_pushes(int cycles, ref int pushed[$]);
    repeat (cycles) begin
      tick();
      if (dut.push_valid) pushed.push_back(int'(dut.push_ptr));
    end
  endtask

  task automatic expect_pushed(string label, int pushed[$], int expected[$]);
    if (pushed.size() != expected.size())
      fail($sformatf("%s: %0d pointers pushed, expected %0d", label, pushed.size(), expected.size()
           ));
    foreach (expected[index]) begin
      int found[$];
      found = pushed.find_index() with (item == expected[index]);
      if (found.size() != 1)
        fail($sformatf("%s: pointer %0d pushed %0d times", label, expected[index], found.size()));
    end
  endtask

  // A discard leaves BUF_USED in the next cycle and the decision of a request
  // DiscardSeen or more cycles later. The shared pool is empty, so the cell
  // after it is admitted only when the reserved minimum sees the discard.
  task automatic discard_cases();
    int values[NumClasses];
    int cells_held[$];
    int pushed[$];
    int expected[$];
    bit ok;
    int ptr;
    int used_before;
    int latency;
    int start;

    for (int lag = DiscardSeen - 1; lag <= DiscardSeen + 1; lag++) begin
      start_case($sformatf("discard %0d cycles before the next request", lag), 1'b0);
      values = '{default: 0};
      values[0] = 1;
      values[1] = Cells;
      set_reserved(values);
      quiet(Settle);
      allocate(0, ok, ptr);
      if (!ok) fail("discard: first cell refused");
      void'(waiting.pop_back());
      quiet(Settle);
      tick();
      discard_cell(ptr);
      if (stats.buf_used[Index] != len_t'(1))
        fail("discard: BUF_USED dropped in the discard cycle");
      tick();
      if (stats.buf_used[Index] != '0)
        fail("discard: BUF_USED still counts the cell after the discard");
      wait_cycles(lag - 1);
      request(0);
      wait_cycles(AllocLatency + 1);
      if (last_ok != (lag >= DiscardSeen))
        fail($sformatf("discard %0d cycles before the request: answer %0b", lag, last_ok));
      quiet(Settle);
    end

    // In a full buffer the discarded cell is free again only once its
    // pointer is back in the free list, DiscardReuse cycles after the discard.
    for (int lag = DiscardReuse - 1; lag <= DiscardReuse; lag++) begin
      start_case($sformatf("discard in a full buffer %0d cycles before the next request", lag),
                 1'b0);
      values = '{default: 0};
      values[0] = Cells;
      set_reserved(values);
      quiet(Settle);
      for (int index = 0; index < Cells; index++) begin
        allocate(0, ok, ptr);
        if (!ok) fail("discard in a full buffer: fill refused");
      end
      waiting.delete();
      quiet(Settle);
      tick();
      discard_cell(ptr);
      wait_cycles(lag);
      request(0);
      wait_cycles(AllocLatency + 1);
      if (last_ok != (lag >= DiscardReuse))
        fail($sformatf(
             "discard in a full buffer %0d cycles before the request: answer %0b", lag, last_ok));
      quiet(Settle);
    end

    // a discard in the cycle of a release and of a count free, and one beside a release alone
    start_case("discard beside a release and a count free", 1'b1);
    for (int index = 0; index < 5; index++) begin
      allocate(index + 2, ok, ptr);
      if (!ok) fail("discard meeting: allocation refused");
      cells_held.push_back(ptr);
    end
    waiting.delete();
    while (slot.phase != phase_t'(PhEnqueue)) tick();
    init_count(cells_held[0], 1);
    while (slot.phase != phase_t'(PhDequeue)) tick();
    decrement(cells_held[0], 1);
    start   = cycle;
    latency = 0;
    while (latency == 0 && cycle - start < 4 * SlotCycles) begin
      tick();
      if (dut.rc_free_valid) latency = cycle - start;
    end
    if (latency == 0) fail("discard meeting: no count free after the last decrement");
    quiet(Settle);

    while (slot.phase != phase_t'(PhEnqueue)) tick();
    init_count(cells_held[1], 1);
    while (slot.phase != phase_t'(PhDequeue)) tick();
    decrement(cells_held[1], 1);
    wait_cycles(latency);
    if (!dut.rc_free_valid) fail("discard meeting: count free not in the expected cycle");
    used_before = int'(stats.buf_used[Index]);
    release_cell(cells_held[2]);
    discard_cell(cells_held[3]);
    pushed.delete();
    tick();
    if (int'(stats.buf_used[Index]) != used_before - 1)
      fail($sformatf(
           "discard meeting: BUF_USED %0d after the discard, expected %0d",
           stats.buf_used[Index],
           used_before - 1
           ));
    collect_pushes(2 * SlotCycles + FreeWindow, pushed);
    if (int'(stats.buf_used[Index]) != used_before - 3)
      fail($sformatf(
           "discard meeting: BUF_USED %0d after the frees, expected %0d",
           stats.buf_used[Index],
           used_before - 3
           ));
    expected = '{cells_held[1], cells_held[2], cells_held[3]};
    expect_pushed("discard meeting", pushed, expected);

    while (slot.phase != phase_t'(PhEnqueue)) tick();
    pushed.delete();
    allocate(6, ok, ptr);
    void'(waiting.pop_back());
    while (slot.phase != phase_t'(PhEnqueue)) tick();
    release_cell(cells_held[4]);
    discard_cell(ptr);
    collect_pushes(2 * SlotCycles + FreeWindow, pushed);
    expected = '{cells_held[4], ptr};
    expect_pushed("discard beside a release", pushed, expected);
    if (stats.buf_used[Index] != '0) fail("discard meeting: BUF_USED not zero at the end");

    // a fenced input keeps the count and the pointer of a discarded cell
    start_case("discard on a fenced input", 1'b1);
    allocate(2, ok, ptr);
    void'(waiting.pop_back());
    quiet(Settle);
    tick();
    ecc_link.dbe = 1'b1;
    ecc_link.dbe_addr = ptr_t'(Cells - 1);
    wait_cycles(3);
    if (!sched.fenced[Index]) fail("discard on a fenced input: no fence");
    pushed.delete();
    tick();
    discard_cell(ptr);
    collect_pushes(2 * SlotCycles + FreeWindow, pushed);
    if (stats.buf_used[Index] != len_t'(1)) fail("discard on a fenced input: BUF_USED changed");
    if (pushed.size() != 0) fail("discard on a fenced input: pointer pushed");
    apply_reset(4);
  endtask

  function automatic bit [NumClasses-1:0] lossless_marks();
    bit [NumClasses-1:0] marks;
    for (int c = 0; c < NumClasses; c++) marks[c] = limits.lossless[c];
    return marks;
  endfunction

  // xoff against the lossless marks while fenced, for a number of slots
  task automatic expect_fenced_xoff(int slots, string label);
    repeat (slots * SlotCycles) begin
      tick();
      if (xoff !== lossless_marks())
        fail($sformatf(
             "%s: xoff %b on a fenced input, lossless marks %b", label, xoff, lossless_marks()));
    end
  endtask

  // new lossless marks at a slot start, followed by the last cycle of that slot
  task automatic change_marks_fenced(bit [NumClasses-1:0] marks, string label);
    limits_t next;
    bit [NumClasses-1:0] previous;
    next = limits;
    previous = lossless_marks();
    for (int c = 0; c < NumClasses; c++) begin
      next.lossless[c] = marks[c];
      if (marks[c] && next.reserved[c] == 0) next.reserved[c] = 1;
    end
    while (slot.phase != '0) tick();
    drive_limits(next);
    for (int phase = 0; phase < SlotCycles - 1; phase++) begin
      if (((xoff ^ previous) & (xoff ^ marks)) != '0)
        fail($sformatf("%s: xoff %b between marks %b and %b", label, xoff, previous, marks));
      tick();
    end
    if (xoff !== marks)
      fail($sformatf("%s: xoff %b in the last cycle of the slot, marks %b", label, xoff, marks));
    expect_fenced_xoff(3, label);
  endtask

  // A fence pauses every lossless class of the active set, paused or not
  // before, and xoff follows later changes of the marks until reset. Class 1
  // is paused when the fence rises, classes 3 and 6 are lossless and not
  // paused, and the others are lossy.
  task automatic fenced_xoff_cases();
    limits_t next;
    bit [NumClasses-1:0] paused;
    int held;
    bit ok;
    int ptr;

    $display("xoff on a fenced input");
    apply_reset(4);
    next = quiet_limits();
    next.reserved[1] = 2;
    next.headroom[1] = 2;
    next.alpha[1] = 0;
    next.lossless[1] = 1'b1;
    next.reserved[3] = Cells / 8;
    next.headroom[3] = 1;
    next.lossless[3] = 1'b1;
    next.reserved[5] = 2;
    next.reserved[6] = 1;
    next.lossless[6] = 1'b1;
    drive_limits(next);
    quiet(Settle);
    held = 0;
    while (!xoff[1] && held < Cells) begin
      allocate(1, ok, ptr);
      if (!ok) break;
      held++;
      quiet(XoffLag + 2);
    end
    allocate(3, ok, ptr);
    allocate(5, ok, ptr);
    quiet(XoffLag + 2);
    paused = '0;
    paused[1] = 1'b1;
    if (xoff !== paused) fail($sformatf("fenced xoff: xoff %b before the fence", xoff));

    // FENCED is set in the cycle after the unit reports the error
    tick();
    ecc_link.dbe = 1'b1;
    ecc_link.dbe_addr = ptr_t'(Cells - 1);
    tick();
    if (!err.dbe[Index]) fail("fenced xoff: error not reported in the next cycle");
    if (xoff !== paused) fail("fenced xoff: xoff changed before FENCED");
    expect_fenced_xoff(1, "fence");

    // requests of every kind are dropped, and a release frees nothing
    for (int cls = 0; cls < NumClasses; cls++) begin
      allocate(cls, ok, ptr);
      if (ok) fail("fenced xoff: allocation granted while fenced");
      if (xoff !== lossless_marks()) fail("fenced xoff: xoff changed by a dropped cell");
    end
    tick();
    release_cell(waiting.pop_front());
    expect_fenced_xoff(FreeWindow, "release while fenced");

    // marks changed by an apply while fenced, the paused class turns lossy
    change_marks_fenced(8'b0110_1000, "class 5 lossless, class 1 lossy");
    change_marks_fenced(8'b0000_0000, "every class lossy");
    change_marks_fenced(8'b1000_0010, "classes 1 and 7 lossless");

    // xoff is low from the first cycle of a reset, and follows the counts after it
    rst_n = 1'b0;
    #1;
    if (xoff !== '0) fail("fenced xoff: xoff high in the first cycle of a reset");
    wait_cycles(4);
    reset_model();
    rst_n = 1'b1;
    wait_cycles(ResetSettle);
    if (sched.fenced[Index]) fail("fenced xoff: fence survived reset");
    repeat (2 * SlotCycles) begin
      tick();
      if (xoff !== '0) fail($sformatf("fenced xoff: xoff %b after reset", xoff));
    end
    allocate(1, ok, ptr);
    if (!ok) fail("fenced xoff: lossless class refused after reset");

    // a fence with no class paused, beside the request of a lossless cell
    quiet(Settle);
    if (xoff !== '0) fail("fenced xoff: xoff high before the second fence");
    while (cycle - last_request < SlotCycles) tick();
    request(7);
    ecc_link.dbe = 1'b1;
    ecc_link.dbe_addr = ptr_t'(0);
    tick();
    if (xoff !== '0) fail("fenced xoff: xoff changed before FENCED");
    expect_fenced_xoff(2, "fence with no class paused");
    change_marks_fenced(8'b0000_0100, "class 2 lossless");
    quiet(AllocLatency + 1);
  endtask

  initial begin
    int seed;
    int modes[5] = '{0, 1, 3, 2, 0};
    int lengths[5] = '{6000, 8 * Cells + 4000, 8 * Cells + 4000, 8 * Cells + 4000, 2000};
    int services[5] = '{85, 45, 70, 45, 85};
    int denses[5] = '{0, 0, 1, 0, 0};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'h9E37_79B9 ^ seed;
    errors = 0;
    cycle = 0;
    sbe_seen = 0;
    dbe_seen = 0;
    next_inject_seen = 0;
    answers = 0;
    grants = 0;
    refusals = 0;
    forced_admits = 0;
    forced_refusals = 0;
    free_limited = 0;
    discards = 0;
    discard_meetings = 0;
    discard_zero_meetings = 0;
    cfg.active = '0;
    drive_idle();
    reset_model();
    $display("admission test, seed %0d, %0d cells, slot %0d", seed, Cells, SlotCycles);

    // directed cases of every rule, then rounds of random traffic, the error
    // tests before the last one
    limit_cases();
    discard_cases();
    apply_reset(5);
    sbe_seen = 0;
    for (int round = 0; round < 5; round++) begin
      if (round == 4) begin
        if (sbe_seen != 0 || dbe_seen != 0 || fence_seen)
          fail("memory error reports in clean traffic");
        free_list_errors();
        count_errors();
        next_pointer_errors();
        two_memory_errors();
        fenced_xoff_cases();
        apply_reset(3);
      end
      tick();
      random_limits(modes[round]);
      quiet(6);
      random_traffic(lengths[round], 90, (round == 0) ? 10 : 15, services[round], denses[round],
                     (round == 2) ? lengths[round] / 2 : -1, modes[round]);
      drain_and_sweep();
    end

    $display(
        "answers %0d, granted %0d, refused %0d, rule forced %0d admits and %0d refusals, %0d near an empty free list",
        answers, grants, refusals, forced_admits, forced_refusals, free_limited);
    $display(
        "headroom admits %0d, lossless drops %0d, xoff rises %0d and falls %0d, %0d limits reached with xoff checked in the next cycle, flush copies %0d, %0d beside a service decrement of the same cell",
        headroom_admits, lossless_drops, xoff_rises, xoff_falls, prompt_rises, flushes,
        same_cell_flushes);
    $display("limit bits checked in %0d cycles, a lossy class at its limit in %0d", limit_checks,
             lossy_limit_cycles);
    $display("discards %0d, %0d beside a release, %0d beside a count free", discards,
             discard_meetings, discard_zero_meetings);
    if (discards < 100 || discard_meetings < 2 || discard_zero_meetings < 5)
      fail("too few discards, or too few beside another free");
    if (lossy_limit_cycles == 0) fail("no lossy class reached its limit");
    if (forced_refusals < 10 || grants < 1000) fail("traffic did not reach the admission limits");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
