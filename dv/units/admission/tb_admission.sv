module tb_admission;
  import mv_pkg::*;

  localparam int Index = 1;
  localparam int Cells = CellsPerInput;

  // a free reaches the admission rule and BUF_USED within FreeWindow cycles,
  // and a freed pointer can be handed out again within SlotCycles + ReturnWindow
  localparam int FreeWindow = 12;
  localparam int ReturnWindow = 16;
  localparam int ResetSettle = 8;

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
  } free_t;

  typedef struct {
    int cycle;
    int cls;
    bit must_admit;
    bit may_admit;
  } request_t;

  cell_t cells[int];
  int use_count[NumClasses];
  int used_total;
  int reserved[NumClasses];
  free_t recent[$];
  int last_free[int];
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

  // rule of the specification on one view of the buffer
  function automatic bit rule(int cls, int class_use[NumClasses], int free_cells);
    int shared_use;
    int reserved_sum;
    int pool;
    shared_use   = 0;
    reserved_sum = 0;
    for (int c = 0; c < NumClasses; c++) begin
      if (class_use[c] > reserved[c]) shared_use += class_use[c] - reserved[c];
      reserved_sum += reserved[c];
    end
    pool = (reserved_sum >= Cells) ? 0 : Cells - reserved_sum;
    return (free_cells > 0) && (class_use[cls] < reserved[cls] || shared_use < pool);
  endfunction

  function automatic void reset_model();
    cells.delete();
    recent.delete();
    last_free.delete();
    waiting.delete();
    queued.delete();
    pending.delete();
    for (int c = 0; c < NumClasses; c++) use_count[c] = 0;
    used_total = 0;
    fence_seen = 1'b0;
    dbe_seen = 0;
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

  function automatic void set_reserved(int values[NumClasses]);
    for (int c = 0; c < NumClasses; c++) begin
      reserved[c] = values[c];
      cfg.active.reserved_min[c] = len_t'(values[c]);
    end
  endfunction

  function automatic void record_free(int ptr, bit from_count);
    free_t entry;
    entry.ptr = ptr;
    entry.cls = cells[ptr].cls;
    entry.cycle = cycle;
    entry.from_count = from_count;
    entry.seen = 1'b0;
    recent.push_back(entry);
    use_count[entry.cls]--;
    used_total--;
    last_free[ptr] = cycle;
    cells.delete(ptr);
  endfunction

  // stimulus, called in the cycle the value is driven
  function automatic void request(int cls);
    int use_now[NumClasses];
    int use_late[NumClasses];
    int free_now;
    int free_late;
    request_t entry;
    if (cycle - last_request < SlotCycles) fail("testbench requests too close");
    last_request = cycle;
    for (int c = 0; c < NumClasses; c++) begin
      use_now[c]  = use_count[c];
      use_late[c] = use_count[c];
    end
    free_now  = Cells - used_total;
    free_late = Cells - used_total;
    foreach (recent[index]) begin
      if (recent[index].cycle >= cycle) use_now[recent[index].cls]++;
      if (recent[index].cycle >= cycle - FreeWindow) use_late[recent[index].cls]++;
      if (recent[index].cycle > cycle - SlotCycles) free_now--;
      if (recent[index].cycle >= cycle - SlotCycles - ReturnWindow) free_late--;
    end
    entry.cycle = cycle;
    entry.cls = cls;
    entry.must_admit = rule(cls, use_late, free_late) && !fence_seen;
    entry.may_admit = rule(cls, use_now, free_now) && !fence_seen;
    if (free_late <= 0 && free_now > 0) free_limited++;
    pending.push_back(entry);
    alloc.req = 1'b1;
    alloc.req_class = class_t'(cls);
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

  function automatic void decrement(int ptr, int amount);
    refcnt.dec_valid = 1'b1;
    refcnt.dec_ptr   = ptr_t'(ptr);
    refcnt.dec_count = refcount_t'(amount);
    cells[ptr].remaining -= amount;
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

    if (alloc.rsp_valid) begin
      request_t entry;
      answers++;
      if (pending.size() == 0 || pending[0].cycle != cycle - AllocLatency) begin
        fail("answer without a request two cycles earlier");
      end else begin
        entry = pending.pop_front();
        last_ok = alloc.rsp_ok;
        last_ptr = int'(alloc.rsp_ptr);
        if (alloc.rsp_ok) begin
          grants++;
          if (!entry.may_admit) fail($sformatf("class %0d admitted against the rule", entry.cls));
          if (cells.exists(last_ptr))
            fail($sformatf("pointer %0d handed out while in use", last_ptr));
          if (last_free.exists(last_ptr) && entry.cycle - last_free[last_ptr] < SlotCycles)
            fail($sformatf(
                 "pointer %0d reused %0d cycles after its free",
                 last_ptr,
                 entry.cycle - last_free[last_ptr]
                 ));
          cells[last_ptr] = '{cls: entry.cls, remaining: 0, queued: 1'b0};
          use_count[entry.cls]++;
          used_total++;
          waiting.push_back(last_ptr);
        end else begin
          refusals++;
          if (entry.must_admit && !(err.dbe[Index] && err.dbe_mem[Index] == MemFreeList))
            fail($sformatf("class %0d refused against the rule", entry.cls));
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

    for (int m = 0; m < NumMems; m++) sbe_seen += int'(err.sbe_count[Index][m]);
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

    if (xoff != '0) fail("xoff raised");

    // frees from the count pipeline match the model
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
    foreach (recent[index]) if (recent[index].cycle >= cycle - FreeWindow) upper++;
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
                                int dense, int reset_at);
    for (int step = 0; step < cycles; step++) begin
      bit busy;
      tick();
      if (step == reset_at) begin
        $display("reset in mid-operation at cycle %0d", cycle);
        apply_reset(3);
        continue;
      end
      busy = 1'b0;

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
    end
  endtask

  // serve every cell and check that the whole buffer can be handed out again
  task automatic drain_and_sweep();
    int zero[NumClasses];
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

    for (int c = 0; c < NumClasses; c++) zero[c] = 0;
    set_reserved(zero);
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

  function automatic void random_reserved(int mode);
    int values[NumClasses];
    for (int c = 0; c < NumClasses; c++) begin
      case (mode)
        0: values[c] = Cells / 64;
        1: values[c] = rand_below(Cells / 6 + 1);
        2: values[c] = (c == 0) ? Cells - Cells / 8 : (c == 1) ? Cells / 4 : rand_below(Cells / 4);
        default: values[c] = (c < 2) ? Cells / 8 : 0;
      endcase
    end
    set_reserved(values);
  endfunction

  // single and double errors in the free list
  task automatic free_list_errors();
    int zero[NumClasses];
    int held[$];
    bit ok;
    int ptr;
    int sbe_before;
    int used_before;

    $display("free list errors");
    apply_reset(4);
    for (int c = 0; c < NumClasses; c++) zero[c] = 0;
    set_reserved(zero);
    quiet(4);
    for (int index = 0; index < Cells; index++) begin
      allocate(index % NumClasses, ok, ptr);
      if (!ok) fail("fill refused");
      held.push_back(ptr);
    end

    // an injection for another input leaves this one alone
    tick();
    inject((Index + 1) % NumPorts, MemFreeList, 1'b1);
    tick();
    release_cell(held[3]);
    quiet(SlotCycles + ReturnWindow);
    tick();
    inject(Index, MemFreeList, 1'b0);
    tick();
    release_cell(held[5]);
    quiet(SlotCycles + ReturnWindow);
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

    tick();
    inject(Index, MemFreeList, 1'b1);
    tick();
    release_cell(held[11]);
    quiet(SlotCycles + ReturnWindow);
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
    int zero[NumClasses];
    bit ok;
    int first;
    int second;
    int sbe_before;
    int used_before;

    $display("reference count errors");
    apply_reset(4);
    for (int c = 0; c < NumClasses; c++) zero[c] = 0;
    set_reserved(zero);
    quiet(4);
    allocate(5, ok, first);
    allocate(6, ok, second);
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
    for (int index = 0; index < 7; index++) begin
      tick();
      ecc_link.sbe_count = 1;
    end
    quiet(16);
    if (sbe_seen != sbe_before + 9) fail("count single-bit error not reported once");
    used_before = int'(stats.buf_used[Index]);
    tick();
    decrement(first, 1);
    quiet(FreeWindow + 2);
    if (int'(stats.buf_used[Index]) != used_before - 1)
      fail("corrected count did not free its cell");

    tick();
    inject(Index, MemRefCount, 1'b1);
    tick();
    init_count(second, 2);
    quiet(6);
    tick();
    decrement(second, 1);
    quiet(8);
    if (dbe_seen != 1 || dbe_mem_seen != MemRefCount || int'(dbe_addr_seen) != second)
      fail($sformatf(
           "count error report %0d mem %0d addr %0d", dbe_seen, dbe_mem_seen, dbe_addr_seen));
    cells[second].queued = 1'b0;
    check_fenced();
  endtask

  // next-pointer reports arrive through the link
  task automatic next_pointer_errors();
    int zero[NumClasses];
    bit ok;
    int ptr;
    int sbe_before;

    $display("next pointer errors");
    apply_reset(4);
    for (int c = 0; c < NumClasses; c++) zero[c] = 0;
    set_reserved(zero);
    quiet(4);
    allocate(1, ok, ptr);
    allocate(2, ok, ptr);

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
    for (int index = 0; index < 3; index++) begin
      tick();
      ecc_link.sbe_count = 1;
    end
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
    cfg.active = '0;
    drive_idle();
    reset_model();
    $display("admission test, seed %0d, %0d cells, slot %0d", seed, Cells, SlotCycles);

    // rounds of random traffic, the error tests before the last one
    apply_reset(5);
    for (int round = 0; round < 5; round++) begin
      if (round == 4) begin
        if (sbe_seen != 0 || dbe_seen != 0 || fence_seen)
          fail("memory error reports in clean traffic");
        free_list_errors();
        count_errors();
        next_pointer_errors();
        apply_reset(3);
      end
      tick();
      random_reserved(modes[round]);
      quiet(6);
      random_traffic(lengths[round], 90, (round == 0) ? 10 : 15, services[round], denses[round],
                     (round == 2) ? lengths[round] / 2 : -1);
      drain_and_sweep();
    end

    $display(
        "answers %0d, granted %0d, refused %0d, rule forced %0d admits and %0d refusals, %0d near an empty free list",
        answers, grants, refusals, forced_admits, forced_refusals, free_limited);
    if (forced_refusals < 10 || grants < 1000) fail("traffic did not reach the admission limits");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
