// group table: sweep, writes, lookups at full rate on every lane, register reads
task automatic test_group_table();
  port_mask_t table_model[NumGroups];
  port_mask_t expected[NumPorts];
  int deadline[NumPorts];
  int next_request[NumPorts];
  int sweep_cycles;
  int read_deadline;
  port_mask_t read_expected;
  int cycle;
  int lookups;

  sweep_cycles = 0;
  while (!group_cfg.sweep_done) begin
    @(posedge clk);
    #1 sweep_cycles++;
  end
  check(sweep_cycles >= NumGroups && sweep_cycles <= NumGroups + 4, $sformatf(
        "sweep took %0d cycles", sweep_cycles));

  for (int group = 0; group < NumGroups; group++) table_model[group] = '0;
  for (int write = 0; write < 40; write++) begin
    group_t group;
    port_mask_t bitmap;
    group = group_t'($urandom_range(NumGroups / 2 - 1, 0));
    bitmap = port_mask_t'({$urandom(), $urandom()});
    group_cfg.wr_valid = 1'b1;
    group_cfg.wr_group = group;
    group_cfg.wr_bitmap = bitmap;
    table_model[group] = bitmap;
    @(posedge clk);
    #1;
  end
  group_cfg.wr_valid = 1'b0;

  for (int lane = 0; lane < NumPorts; lane++) begin
    deadline[lane] = -1;
    next_request[lane] = int'($urandom_range(SlotCycles - 1, 0));
  end
  read_deadline = -1;
  lookups = 0;
  for (cycle = 0; cycle < 60 * SlotCycles; cycle++) begin
    @(posedge clk);
    #1;
    for (int lane = 0; lane < NumPorts; lane++) begin
      if (lookup.rsp_valid[lane]) begin
        check(deadline[lane] >= cycle, $sformatf("unexpected or late answer on lane %0d", lane));
        check(lookup.rsp_bitmap[lane] == expected[lane], $sformatf(
              "lane %0d bitmap %h, expected %h", lane, lookup.rsp_bitmap[lane], expected[lane]));
        deadline[lane] = -1;
      end else begin
        check(deadline[lane] == -1 || deadline[lane] > cycle, $sformatf(
              "lane %0d not answered within %0d cycles", lane, SlotCycles));
      end
    end
    if (group_cfg.rd_valid) begin
      check(read_deadline >= cycle && group_cfg.rd_bitmap == read_expected, $sformatf(
            "register read %h, expected %h", group_cfg.rd_bitmap, read_expected));
      read_deadline = -1;
    end else begin
      check(read_deadline == -1 || read_deadline > cycle, "register read not answered");
    end

    lookup.req = '0;
    group_cfg.rd_req = 1'b0;
    for (int lane = 0; lane < NumPorts; lane++) begin
      if (cycle == next_request[lane]) begin
        group_t group;
        group = group_t'($urandom_range(NumGroups - 1, 0));
        lookup.req[lane] = 1'b1;
        lookup.group[lane] = group;
        expected[lane] = table_model[group];
        deadline[lane] = cycle + SlotCycles;
        next_request[lane] = cycle + SlotCycles +
            (($urandom_range(1, 0) == 0) ? 0 : int'($urandom_range(3, 1)));
        lookups++;
      end
    end
    if (read_deadline == -1 && $urandom_range(3, 0) == 0) begin
      group_t group;
      group = group_t'($urandom_range(NumGroups - 1, 0));
      group_cfg.rd_req = 1'b1;
      group_cfg.rd_group = group;
      read_expected = table_model[group];
      read_deadline = cycle + 8;
    end
  end
  lookup.req = '0;
  group_cfg.rd_req = 1'b0;
  repeat (2 * SlotCycles) @(posedge clk);
  #1;
  check(lookups > 40 * NumPorts, "too few lookups issued");
  $display("group table: sweep %0d cycles, %0d lookups", sweep_cycles, lookups);
endtask

// replicator: masking by the enables of the enqueue slot, admit, drop and the release of an empty set
task automatic test_replicator();
  logic pending;
  enq_kind_e kind;
  ptr_t ptr;
  class_t cls;
  port_mask_t bitmap;
  int events;

  pending = 1'b0;
  events  = 0;
  next_slot();
  for (int slot_index = 0; slot_index < 300; slot_index++) begin
    logic new_request;
    int request_phase;
    enq_kind_e new_kind;
    ptr_t new_ptr;
    class_t new_cls;
    port_mask_t new_bitmap;
    port_mask_t masked;

    // enables change at the slot boundary
    cfg.active.out_enable = port_mask_t'({$urandom(), $urandom()}) | port_mask_t'({$urandom(), $urandom()});
    new_request = ($urandom_range(3, 0) != 0);
    // a request at or after the enqueue phase is served at the next slot's enqueue phase
    request_phase = int'($urandom_range(SlotCycles - 1, PhEnqueue));
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2: new_kind = EnqDrop;
      default: new_kind = EnqAdmit;
    endcase
    new_ptr = ptr_t'($urandom());
    new_cls = class_t'($urandom());
    new_bitmap = ($urandom_range(2, 0) == 0) ? port_mask_t'(1) << $urandom_range(NumPorts - 1, 0) :
        port_mask_t'({$urandom(), $urandom()});
    masked = bitmap & cfg.active.out_enable;

    for (int phase = 0; phase < SlotCycles; phase++) begin
      logic expect_enq;
      logic expect_init;
      logic expect_release;
      logic expect_arrival;
      logic expect_accepted;
      logic expect_dropped;

      expect_enq = pending && (phase == PhEnqueue) && (kind == EnqAdmit) && (masked != '0);
      expect_release = pending && (phase == PhEnqueue) && (kind == EnqAdmit) && (masked == '0);
      expect_arrival = pending && (phase == PhEnqueue) && (expect_enq || (kind == EnqDrop));
      expect_init = expect_enq;
      expect_accepted = expect_enq;
      expect_dropped = pending && (phase == PhEnqueue)
          && ((kind == EnqDrop) || ((kind == EnqAdmit) && (masked == '0)));

      check(voq_enq.valid == expect_enq, "voq enqueue valid");
      check(refcnt.init_valid == expect_init, "reference count init valid");
      check(refcnt.release_valid == expect_release, "release valid");
      check(replicated.valid == expect_arrival, "arrival valid");
      check(stats.accepted[0] == expect_accepted, "accepted count");
      check(stats.dropped[0] == expect_dropped, "dropped count");
      if (expect_enq) begin
        check(voq_enq.bitmap == masked && voq_enq.ptr == ptr && voq_enq.cls == cls,
              "voq enqueue fields");
        check(refcnt.init_ptr == ptr && refcnt.init_count == refcount_t'($countones(masked)),
              "reference count fields");
        events++;
      end
      if (expect_release) check(refcnt.release_ptr == ptr, "release pointer");
      if (expect_arrival) begin
        check(
            replicated.bitmap == masked && replicated.cls == cls
              && replicated.dropped == (kind == EnqDrop),
            "arrival fields");
      end
      if (expect_accepted || expect_dropped) check(stats.in_class[0] == cls, "statistics class");

      enq_req.valid = new_request && (phase == request_phase);
      enq_req.kind = new_kind;
      enq_req.ptr = new_ptr;
      enq_req.cls = new_cls;
      enq_req.bitmap = new_bitmap;
      @(posedge clk);
      #1;
    end
    enq_req.valid = 1'b0;
    pending = new_request;
    kind = new_kind;
    ptr = new_ptr;
    cls = new_cls;
    bitmap = new_bitmap;
  end
  cfg.active.out_enable = '1;
  check(events > 100, "too few enqueues");
  $display("replicator: %0d enqueues checked", events);
endtask

// lane layout, one lane per eight outputs
task automatic test_lanes();
  int entries;
  entries = $bits(u_weight.g_lane[0].u_lane.arrival_hit);
  check(entries == ((NumPorts < 8) ? NumPorts : 8) * NumClasses, $sformatf(
        "first lane holds %0d queues", entries));
endtask

// line-rate broadcast against the per-slot rate recurrence
localparam int Window = LagSlots + 1;

real history_rate[Window][NumPorts][2];
real history_backlog[Window][NumPorts][2];
real worst_rate_error = 0.0;

task automatic broadcast_check(input int slot_index, input real tolerance);
  for (int j = 0; j < NumPorts; j++) begin
    for (int c = 0; c < 2; c++) begin
      real rate_low;
      real rate_high;
      real backlog_low;
      real backlog_high;
      real length;
      real key_low;
      real key_high;
      real observed;
      rate_low = 2.0;
      rate_high = 0.0;
      backlog_low = 1.0e9;
      backlog_high = 0.0;
      for (int age = 0; age < Window; age++) begin
        if (history_rate[age][j][c] < rate_low) rate_low = history_rate[age][j][c];
        if (history_rate[age][j][c] > rate_high) rate_high = history_rate[age][j][c];
        if (history_backlog[age][j][c] < backlog_low) backlog_low = history_backlog[age][j][c];
        if (history_backlog[age][j][c] > backlog_high) backlog_high = history_backlog[age][j][c];
      end
      length = real'(weight.class_len[j][c]);
      key_low = model_log(length, backlog_low * (1.0 - tolerance),
                          rate_high * (1.0 + tolerance) + 2.0 / 65536.0, 1'b1) - 3.0 / 1024.0;
      key_high = model_log(length, backlog_high * (1.0 + tolerance) + 0.01,
                           rate_low * (1.0 - tolerance) - 2.0 / 65536.0, 1'b0) + 3.0 / 1024.0;
      observed = key_log(weight.class_key[j][c]);
      check(observed >= key_low && observed <= key_high, $sformatf(
            "slot %0d queue (%0d,%0d) key %f outside [%f, %f]",
            slot_index,
            j,
            c,
            observed,
            key_low,
            key_high
            ));
      check(weight.class_key[j][c][KeyWidth-2-:TierWidth] == tier_t'(c), "key tier");
    end
  end
endtask

task automatic test_broadcast();
  real rate[NumPorts][2];
  real backlog[NumPorts][2];
  real decay;
  int checked;

  test_lanes();
  cfg.active.rate_shift = 4'd6;
  cfg.active.age_limit = 16'hFFFF;
  decay = 1.0 - 1.0 / 64.0;
  for (int j = 0; j < NumPorts; j++) begin
    weight.class_len[j][0] = len_t'(100 + j);
    weight.class_len[j][1] = len_t'(3);
    for (int c = 0; c < 2; c++) begin
      rate[j][c] = 0.0;
      backlog[j][c] = 0.0;
      for (int age = 0; age < Window; age++) begin
        history_rate[age][j][c] = 0.0;
        history_backlog[age][j][c] = 0.0;
      end
    end
  end

  checked = 0;
  next_slot();
  for (int slot_index = 0; slot_index < 700; slot_index++) begin
    class_t cls;
    logic   dropped;
    cls = (slot_index % 4 == 3) ? class_t'(1) : class_t'(0);
    dropped = (cls == class_t'(1)) && (slot_index % 8 == 3);

    // every output in every slot, class 0 heads move at each slot
    to_phase(PhEnqueue);
    arrival.valid = 1'b1;
    arrival.dropped = dropped;
    arrival.cls = cls;
    arrival.bitmap = '1;
    @(posedge clk);
    #1 arrival.valid = 1'b0;
    to_phase(PhDequeue);
    for (int j = 0; j < NumPorts; j++) weight.head_change[j][0] = 1'b1;
    @(posedge clk);
    #1 weight.head_change = '0;

    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < 2; c++) begin
        real arrived;
        arrived = (class_t'(c) == cls) ? 1.0 : 0.0;
        rate[j][c] = rate[j][c] + (arrived - rate[j][c]) / 64.0;
        backlog[j][c] = backlog[j][c] * decay + (((class_t'(c) == cls) && dropped) ? 1.0 : 0.0);
        for (int age = Window - 1; age > 0; age--) begin
          history_rate[age][j][c] = history_rate[age-1][j][c];
          history_backlog[age][j][c] = history_backlog[age-1][j][c];
        end
        history_rate[0][j][c] = rate[j][c];
        history_backlog[0][j][c] = backlog[j][c];
      end
    end

    if (slot_index >= Window && slot_index % 10 == 0) begin
      broadcast_check(slot_index, 0.01);
      checked++;
    end
  end

  // voq key is the largest key of the non-empty classes, one cycle later
  for (int sample = 0; sample < 20; sample ++) begin
    key_t largest[NumPorts];
    for (int j = 0; j < NumPorts; j++) begin
      largest[j] = (weight.class_key[j][0] > weight.class_key[j][1]) ? weight.class_key[j][0]
                                                                    : weight.class_key[j][1];
    end
    @(posedge clk);
    #1;
    for (int j = 0; j < NumPorts; j++) begin
      check(sched.voq_key[0][j] == largest[j], $sformatf("voq key of output %0d", j));
    end
  end
  $display("broadcast: %0d slots checked", checked);
endtask

// a queue that never had an arrival meets the floor
task automatic floor_case(input int output_index, input logic [RateWidth-1:0] rate_floor);
  real expected;
  real observed;
  cfg.active.rate_floor = rate_floor;
  weight.class_len[output_index][5] = len_t'(21);
  to_phase(PhDequeue);
  weight.head_change[output_index][5] = 1'b1;
  @(posedge clk);
  #1 weight.head_change = '0;
  repeat (LagSlots) next_slot();
  expected = $ln(21.0 / (real'((rate_floor == 0) ? 1 : rate_floor) / 65536.0)) / $ln(2.0);
  observed = key_log(weight.class_key[output_index][5]);
  check(observed >= expected - 3.0 / 1024.0 && observed <= expected + 3.0 / 1024.0, $sformatf(
        "floor %h: key %f, expected %f", rate_floor, observed, expected));
endtask

// the ceiling is set out of reach, so the keys follow the rate alone
localparam logic [CeilingWidth-1:0] NoCeiling = '1;

task automatic test_floor();
  cfg.active.length_ceiling = NoCeiling;
  floor_case(NumPorts - 1, 16'h0040);
  floor_case(NumPorts - 2, 16'h1234);
  floor_case(NumPorts - 2, 16'h0000);
  cfg.active.rate_floor = 16'h0040;
  cfg.active.length_ceiling = 5'd8;
  $display("floor: done");
endtask

// length ceiling
localparam int CeilingClass = 7;
localparam int MaxLength = (1 << LenWidth) - 1;

// key of a queue that never had an arrival, in units of 2^-10, from the
// integer numerator and the denominator at the floor
function automatic int ceiling_expected(input int ceiling, input int rate_floor, input int length);
  longint denominator;
  longint cap;
  longint numerator;
  real exact;
  denominator = (rate_floor == 0) ? 1 : rate_floor;
  cap = (ceiling >= 8) ? denominator << (ceiling - 8) : denominator >> (8 - ceiling);
  numerator = (longint'(length) * 256 < cap) ? longint'(length) * 256 : cap;
  if (numerator == 0) return 0;
  exact = 1024.0 * $ln(real'(numerator) * 256.0 / real'(denominator)) / $ln(2.0);
  if (exact < 0.0) return 0;
  if (exact > 32767.0) return 32767;
  return int'($floor(exact));
endfunction

task automatic ceiling_case(input int ceiling, input int rate_floor, input int length);
  int expected;
  int observed;
  bit reached;
  longint denominator;
  cfg.active.length_ceiling = CeilingWidth'(ceiling);
  cfg.active.rate_floor = RateWidth'(rate_floor);
  weight.class_len[NumPorts-1][CeilingClass] = len_t'(length);
  pulse_head(NumPorts - 1, CeilingClass);
  repeat (LagSlots) next_slot();
  expected = ceiling_expected(ceiling, rate_floor, length);
  observed = int'(weight.class_key[NumPorts-1][CeilingClass][LogWidth-1:0]);
  denominator = (rate_floor == 0) ? 1 : rate_floor;
  reached = (ceiling >= 8) && (longint'(length) * 256 >= (denominator << (ceiling - 8)));
  if (reached) begin
    check(observed == 1024 * ceiling, $sformatf(
          "w %0d floor %h length %0d at the ceiling: key %0d, expected exactly %0d",
          ceiling, rate_floor, length, observed, 1024 * ceiling));
  end else begin
    check(observed >= expected - 3 && observed <= expected + 3, $sformatf(
          "w %0d floor %h length %0d: key %0d, expected %0d", ceiling, rate_floor, length, observed,
          expected));
  end
endtask

// queues past the ceiling with no drops tie exactly, whatever their rates
task automatic ceiling_tie(input int ceiling, output int compared);
  int key_rated;
  int key_idle;
  cfg.active.length_ceiling = CeilingWidth'(ceiling);
  compared = 0;
  next_slot();
  for (int slot_index = 0; slot_index < 200; slot_index++) begin
    to_phase(PhEnqueue);
    arrival.valid = (slot_index % 16 == 1);
    arrival.dropped = 1'b0;
    arrival.cls = class_t'(CeilingClass);
    arrival.bitmap = port_mask_t'(1);
    @(posedge clk);
    #1 arrival.valid = 1'b0;
    to_phase(PhDequeue);
    @(posedge clk);
    #1;
    if (slot_index >= 100) begin
      key_rated = int'(weight.class_key[0][CeilingClass][LogWidth-1:0]);
      key_idle  = int'(weight.class_key[1][CeilingClass][LogWidth-1:0]);
      check(key_rated == 1024 * ceiling && key_idle == 1024 * ceiling, $sformatf(
            "w %0d: keys %0d and %0d past the ceiling, expected both %0d", ceiling, key_rated,
            key_idle, 1024 * ceiling));
      compared++;
    end
  end
endtask

// drop backlog added after the cap, against the per-slot recurrences
task automatic ceiling_backlog(output int checked);
  localparam int Output = 2 % NumPorts;
  real rate;
  real backlog;
  real decay;
  real rates[Window];
  real backlogs[Window];
  rate = 0.0;
  backlog = 0.0;
  decay = 1.0 - 1.0 / 16.0;
  for (int age = 0; age < Window; age++) begin
    rates[age] = 0.0;
    backlogs[age] = 0.0;
  end
  checked = 0;
  next_slot();
  for (int slot_index = 0; slot_index < 400; slot_index++) begin
    logic arrived;
    logic dropped;
    arrived = (slot_index % 4 == 0);
    dropped = (slot_index % 8 == 0);
    to_phase(PhEnqueue);
    arrival.valid = arrived;
    arrival.dropped = dropped;
    arrival.cls = class_t'(CeilingClass);
    arrival.bitmap = port_mask_t'(1) << Output;
    @(posedge clk);
    #1 arrival.valid = 1'b0;
    to_phase(PhDequeue);
    @(posedge clk);
    #1;

    rate = rate + ((arrived ? 1.0 : 0.0) - rate) / 16.0;
    backlog = backlog * decay + (dropped ? 1.0 : 0.0);
    for (int age = Window - 1; age > 0; age--) begin
      rates[age] = rates[age-1];
      backlogs[age] = backlogs[age-1];
    end
    rates[0] = rate;
    backlogs[0] = backlog;

    if (slot_index >= Window && slot_index % 5 == 0) begin
      real rate_low;
      real rate_high;
      real backlog_low;
      real backlog_high;
      real key_low;
      real key_high;
      real observed;
      rate_low = 2.0;
      rate_high = 0.0;
      backlog_low = 1.0e9;
      backlog_high = 0.0;
      for (int age = 0; age < Window; age++) begin
        if (rates[age] < rate_low) rate_low = rates[age];
        if (rates[age] > rate_high) rate_high = rates[age];
        if (backlogs[age] < backlog_low) backlog_low = backlogs[age];
        if (backlogs[age] > backlog_high) backlog_high = backlogs[age];
      end
      key_low = model_log(real'(MaxLength), backlog_low * 0.99, rate_high * 1.01 + 2.0 / 65536.0,
                          1'b1) - 3.0 / 1024.0;
      key_high = model_log(real'(MaxLength), backlog_high * 1.01 + 0.01,
                           rate_low * 0.99 - 2.0 / 65536.0, 1'b0) + 3.0 / 1024.0;
      observed = key_log(weight.class_key[Output][CeilingClass]);
      check(observed >= key_low && observed <= key_high, $sformatf(
            "w %0d slot %0d backlog queue key %f outside [%f, %f]",
            cfg.active.length_ceiling,
            slot_index,
            observed,
            key_low,
            key_high
            ));
      checked++;
    end
  end
endtask

task automatic test_ceiling();
  logic [3:0] saved_shift;
  int compared;
  int tied;
  int checked;
  saved_shift = cfg.active.rate_shift;
  cfg.active.rate_shift = 4'd4;

  // below, at and above the ceiling, with the rate at the floor
  ceiling_case(8, 16'h0800, 5);
  ceiling_case(8, 16'h0800, 8);
  ceiling_case(8, 16'h0800, 20);
  ceiling_case(0, 16'h8000, 3);
  ceiling_case(0, 16'hFFFF, 1);
  ceiling_case(4, 16'h1234, 1);
  ceiling_case(4, 16'h1234, 2);
  ceiling_case(12, 16'h0100, 10);
  ceiling_case(12, 16'h0100, 16);
  ceiling_case(20, 16'h0001, 16);
  ceiling_case(24, 16'h0000, 31);
  ceiling_case(31, 16'h0040, 1);
  ceiling_case(31, 16'h0040, MaxLength);
  ceiling_case(31, 16'h0000, MaxLength);
  cfg.active.rate_floor = 16'h0040;

  // a queue at about 1/16 cells per slot and one at the floor
  for (int j = 0; j < 2; j++) weight.class_len[j][CeilingClass] = len_t'(MaxLength);
  ceiling_tie(8, tied);
  if (MaxLength > 128) begin
    ceiling_tie(10, compared);
    tied += compared;
  end
  for (int j = 0; j < 2; j++) weight.class_len[j][CeilingClass] = '0;

  weight.class_len[2%NumPorts][CeilingClass] = len_t'(MaxLength);
  cfg.active.length_ceiling = 5'd4;
  ceiling_backlog(checked);
  weight.class_len[2%NumPorts][CeilingClass] = '0;
  weight.class_len[NumPorts-1][CeilingClass] = '0;

  cfg.active.length_ceiling = 5'd8;
  cfg.active.rate_shift = saved_shift;
  $display("ceiling: %0d tied slots, %0d backlog slots checked", tied, checked);
endtask

// age override after the limit, held across the slot count wrap
task automatic pulse_head(input int output_index, input int class_index);
  to_phase(PhDequeue);
  weight.head_change[output_index][class_index] = 1'b1;
  @(posedge clk);
  #1 weight.head_change = '0;
endtask

function automatic logic aged(input int output_index, input int class_index);
  return weight.class_key[output_index][class_index][KeyWidth-1];
endfunction

task automatic test_age();
  int start;
  int late;
  int output_c;
  int output_a;
  output_c = NumPorts - 1;
  output_a = 0;
  weight.class_len[output_c][2] = len_t'(1);
  weight.class_len[output_a][3] = len_t'(1);

  // short limit
  cfg.active.age_limit = 16'd100;
  pulse_head(output_c, 2);
  start = 0;
  for (int wait_slots = 1; wait_slots <= 100 + AgeLagSlots + 2; wait_slots++) begin
    next_slot();
    if (wait_slots >= LagSlots && wait_slots <= 100)
      check(!aged(output_c, 2), $sformatf("aged after %0d slots", wait_slots));
    if (wait_slots > 100 + AgeLagSlots) check(aged(output_c, 2), "not aged after the limit");
  end

  // longest limit, set only by the wrap
  cfg.active.age_limit = 16'hFFFF;
  pulse_head(output_a, 3);
  late = 0;
  for (int wait_slots = 1; wait_slots <= 65536 + AgeLagSlots + 100; wait_slots++) begin
    next_slot();
    check(aged(output_c, 2), "age override lost while the head stayed");
    if (wait_slots >= LagSlots && wait_slots <= 65535) begin
      if (aged(output_a, 3)) late++;
    end
    if (wait_slots >= 65536 + AgeLagSlots) check(aged(output_a, 3), "not aged after the wrap");
  end
  check(late == 0, $sformatf("aged too early in %0d slots", late));

  // head change clears it
  pulse_head(output_c, 2);
  repeat (LagSlots) next_slot();
  for (int wait_slots = 0; wait_slots < 50; wait_slots++) begin
    check(!aged(output_c, 2), "age override kept after a head change");
    next_slot();
  end
  $display("age: done");
endtask

// rate decay over varied visit intervals with cells queued
localparam int DecayWindow = AgeLagSlots + 1;
localparam int DecayClass = 4;

real decay_history[DecayWindow][NumPorts];

function automatic logic decay_arrival(input int output_index, input int slot_index);
  int pattern;
  pattern = output_index % 4;
  if (slot_index < 300) begin
    case (pattern)
      0: return 1'b1;
      1: return (slot_index % 3) == 0;
      2: return (slot_index % 2) == 0;
      default: return (slot_index % 8) == output_index % 8;
    endcase
  end
  if (slot_index < 900) begin
    if (pattern == 0 || pattern == 2) return 1'b0;
    return (slot_index % (5 + 2 * output_index % 11)) == 0;
  end
  return (pattern != 1) && ((slot_index + output_index) % 3 == 0);
endfunction

task automatic test_decay();
  real rate[NumPorts];
  real decay;
  real length;
  int checked;
  logic [3:0] saved_shift;

  // a long time constant keeps the refresh-only decay visible
  saved_shift = cfg.active.rate_shift;
  cfg.active.rate_shift = 4'd8;
  cfg.active.length_ceiling = NoCeiling;
  decay = 1.0 - 1.0 / 256.0;
  length = 12.0;
  for (int j = 0; j < NumPorts; j++) begin
    weight.class_len[j][DecayClass] = len_t'(12);
    rate[j] = 0.0;
    for (int age = 0; age < DecayWindow; age++) decay_history[age][j] = 0.0;
  end

  checked = 0;
  next_slot();
  for (int slot_index = 0; slot_index < 1200; slot_index++) begin
    port_mask_t bitmap;
    bitmap = '0;
    for (int j = 0; j < NumPorts; j++) bitmap[j] = decay_arrival(j, slot_index);

    to_phase(PhEnqueue);
    arrival.valid = (bitmap != '0);
    arrival.dropped = 1'b0;
    arrival.cls = class_t'(DecayClass);
    arrival.bitmap = bitmap;
    @(posedge clk);
    #1 arrival.valid = 1'b0;
    to_phase(PhDequeue);
    @(posedge clk);
    #1;

    // model update and window shift
    for (int j = 0; j < NumPorts; j++) begin
      rate[j] = rate[j] * decay + (bitmap[j] ? 1.0 / 256.0 : 0.0);
      for (int age = DecayWindow - 1; age > 0; age--) decay_history[age][j] = decay_history[age-1][j];
      decay_history[0][j] = rate[j];
    end

    // an idle queue is seen only by the refresh, so the key may be an age lag old
    if (slot_index >= DecayWindow && slot_index % 5 == 0) begin
      for (int j = 0; j < NumPorts; j++) begin
        real rate_low;
        real rate_high;
        real key_low;
        real key_high;
        real observed;

        rate_low = 2.0;
        rate_high = 0.0;
        for (int age = 0; age < DecayWindow; age++) begin
          if (decay_history[age][j] < rate_low) rate_low = decay_history[age][j];
          if (decay_history[age][j] > rate_high) rate_high = decay_history[age][j];
        end
        key_low = model_log(length, 0.0, rate_high * 1.01 + 2.0 / 65536.0, 1'b1) - 3.0 / 1024.0;
        key_high = model_log(length, 0.0, rate_low * 0.99 - 2.0 / 65536.0, 1'b0) + 3.0 / 1024.0;
        observed = key_log(weight.class_key[j][DecayClass]);
        check(observed >= key_low && observed <= key_high, $sformatf(
              "decay slot %0d queue (%0d,%0d) key %f outside [%f, %f]",
              slot_index,
              j,
              DecayClass,
              observed,
              key_low,
              key_high
              ));
      end
      checked++;
    end
  end

  for (int j = 0; j < NumPorts; j++) weight.class_len[j][DecayClass] = '0;
  cfg.active.rate_shift = saved_shift;
  cfg.active.length_ceiling = 5'd8;
  $display("decay: %0d slots checked", checked);
endtask

// estimator bias against the per-slot model, bernoulli and periodic arrivals
localparam int BiasClass = 6;
localparam int BiasLength = (LenWidth > 10) ? 1000 : (1 << LenWidth) - 1;
localparam int BiasHistory = 128;
localparam int BiasGroups = 3;

real bias_model[BiasHistory][NumPorts];
real bias_visit_rtl[NumPorts];
real bias_visit_model[NumPorts];
int bias_visits[NumPorts];
logic bias_measuring = 1'b0;
slot_count_t bias_start;

function automatic int bias_group(input int output_index);
  return (output_index % 4 < 2) ? 0 : output_index % 4 - 1;
endfunction

function automatic logic bias_arrival(input int output_index, input int slot_index);
  case (bias_group(output_index))
    0: return $urandom_range(9999, 0) < 400;
    1: return (slot_index + 7 * output_index) % 25 == 0;
    default: return (slot_index + 5 * output_index) % 31 == 0;
  endcase
endfunction

// every state write of a bias queue, against the model at its stamp
for (genvar lane = 0; lane < (NumPorts + 7) / 8; lane++) begin : g_bias_monitor
  always @(posedge clk) begin
    if (bias_measuring && u_weight.g_lane[lane].u_lane.write_enable
        && !u_weight.g_lane[lane].u_lane.clearing_q
        && (int'(u_weight.g_lane[lane].u_lane.write_entry) % NumClasses == BiasClass)) begin
      int output_index;
      slot_count_t stamp;
      output_index = lane * 8 + int'(u_weight.g_lane[lane].u_lane.write_entry) / NumClasses;
      stamp = u_weight.g_lane[lane].u_lane.write_data.stamp;
      if (slot_count_t'(stamp - bias_start) < slot_count_t'(16'h8000)) begin
        bias_visit_rtl[output_index] += real'(u_weight.g_lane[lane].u_lane.write_data.rate)
            / $pow(2.0, real'($bits(u_weight.g_lane[lane].u_lane.write_data.rate)));
        bias_visit_model[output_index] += bias_model[int'(stamp) % BiasHistory][output_index];
        bias_visits[output_index]++;
      end
    end
  end
end

task automatic bias_run(input logic [3:0] shift, input int measure_slots);
  real rate[NumPorts];
  real key_sum[NumPorts];
  real model_sum[NumPorts];
  real visit_rtl[BiasGroups];
  real visit_model[BiasGroups];
  real lowest[BiasGroups];
  real highest[BiasGroups];
  real average[BiasGroups];
  int queues[BiasGroups];
  int warmup_slots;
  string names[BiasGroups];

  names = '{"bernoulli 0.04", "one in 25", "one in 31"};
  cfg.active.rate_shift = shift;
  warmup_slots = 12 * (1 << shift) + 100;
  for (int j = 0; j < NumPorts; j++) begin
    rate[j] = 0.0;
    key_sum[j] = 0.0;
    model_sum[j] = 0.0;
    bias_visit_rtl[j] = 0.0;
    bias_visit_model[j] = 0.0;
    bias_visits[j] = 0;
  end

  next_slot();
  for (int slot_index = 0; slot_index < warmup_slots + measure_slots; slot_index++) begin
    port_mask_t bitmap;
    logic measuring;
    measuring = slot_index >= warmup_slots;
    bitmap = '0;
    for (int j = 0; j < NumPorts; j++) bitmap[j] = bias_arrival(j, slot_index);

    // arrivals and the model of the same slot
    to_phase(PhEnqueue);
    if (measuring && !bias_measuring) bias_start = slot.slot_count;
    bias_measuring = measuring;
    arrival.valid = (bitmap != '0);
    arrival.dropped = 1'b0;
    arrival.cls = class_t'(BiasClass);
    arrival.bitmap = bitmap;
    for (int j = 0; j < NumPorts; j++) begin
      rate[j] = rate[j] + ((bitmap[j] ? 1.0 : 0.0) - rate[j]) / real'(1 << shift);
      bias_model[int'(slot.slot_count) % BiasHistory][j] = rate[j];
    end
    @(posedge clk);
    #1 arrival.valid = 1'b0;
    to_phase(PhDequeue);

    // rate behind the key against the model window
    if (measuring) begin
      for (int j = 0; j < NumPorts; j++) begin
        real rate_low;
        real rate_high;
        real observed;
        real key_low;
        real key_high;
        rate_low = 2.0;
        rate_high = 0.0;
        for (int age = 0; age < DecayWindow; age++) begin
          real past;
          past = bias_model[(int'(slot.slot_count) - age + BiasHistory) % BiasHistory][j];
          if (past < rate_low) rate_low = past;
          if (past > rate_high) rate_high = past;
        end
        observed = key_log(weight.class_key[j][BiasClass]);
        key_low = model_log(real'(BiasLength), 0.0, rate_high * 1.01 + 2.0 / 65536.0, 1'b1) - 3.0 / 1024.0;
        key_high = model_log(real'(BiasLength), 0.0, rate_low * 0.99 - 2.0 / 65536.0, 1'b0) + 3.0 / 1024.0;
        check(observed >= key_low && observed <= key_high, $sformatf(
              "bias k=%0d slot %0d queue (%0d,%0d) key %f outside [%f, %f]",
              shift,
              slot_index,
              j,
              BiasClass,
              observed,
              key_low,
              key_high
              ));
        key_sum[j] += real'(BiasLength) / $pow(2.0, observed);
        model_sum[j] += rate[j];
      end
    end
  end
  bias_measuring = 1'b0;
  repeat (3) next_slot();

  // ratios of sums, per group
  for (int group = 0; group < BiasGroups; group++) begin
    visit_rtl[group] = 0.0;
    visit_model[group] = 0.0;
    lowest[group] = 1.0e9;
    highest[group] = 0.0;
    average[group] = 0.0;
    queues[group] = 0;
  end
  for (int j = 0; j < NumPorts; j++) begin
    int group;
    real ratio;
    group = bias_group(j);
    check(bias_visits[j] > measure_slots / 70, $sformatf("queue %0d visited %0d times", j, bias_visits[j]));
    check(model_sum[j] > 0.0, $sformatf("queue %0d had no arrivals", j));
    visit_rtl[group] += bias_visit_rtl[j];
    visit_model[group] += bias_visit_model[j];
    ratio = key_sum[j] / model_sum[j];
    if (ratio < lowest[group]) lowest[group] = ratio;
    if (ratio > highest[group]) highest[group] = ratio;
    average[group] += ratio;
    queues[group]++;
  end
  for (int group = 0; group < BiasGroups; group++) begin
    $display("bias k=%0d %s: state %.4f of the model at its stamp, key %.4f of the model over time (queues %.4f to %.4f)",
             shift, names[group], visit_rtl[group] / visit_model[group], average[group] / queues[group],
             lowest[group], highest[group]);
  end
endtask

task automatic test_bias();
  logic [3:0] saved_shift;
  logic [RateWidth-1:0] saved_floor;
  saved_shift = cfg.active.rate_shift;
  saved_floor = cfg.active.rate_floor;
  cfg.active.rate_floor = 16'h0001;
  cfg.active.length_ceiling = NoCeiling;
  for (int j = 0; j < NumPorts; j++) weight.class_len[j][BiasClass] = len_t'(BiasLength);
  bias_run(4'd4, 6000);
  bias_run(4'd6, 6000);
  bias_run(4'd8, 6000);
  for (int j = 0; j < NumPorts; j++) weight.class_len[j][BiasClass] = '0;
  cfg.active.rate_shift = saved_shift;
  cfg.active.rate_floor = saved_floor;
  cfg.active.length_ceiling = 5'd8;
  $display("bias: done");
endtask

// age override lag over every refresh alignment, with or without a visit just before the limit
task automatic age_sweep(input logic visit_before, output int worst);
  localparam int Queues = ((NumPorts < 8) ? NumPorts : 8) * NumClasses;
  localparam int Limit = 200;
  int since[Queues];
  int seen[Queues];
  logic found[Queues];

  cfg.active.age_limit = 16'(Limit);
  for (int q = 0; q < Queues; q++) begin
    weight.class_len[q/NumClasses][q%NumClasses] = len_t'(1);
    seen[q] = -1;
    found[q] = 1'b0;
  end

  // head changes two slots apart, so queue q meets the refresh at every alignment
  next_slot();
  for (int slot_index = 0; slot_index < 2 * Queues + Limit + AgeLagSlots + 4; slot_index++) begin
    if (visit_before && slot_index >= Limit && (slot_index - Limit) % 2 == 0
        && (slot_index - Limit) / 2 < Queues) begin
      int arriving;
      arriving = (slot_index - Limit) / 2;
      to_phase(PhEnqueue);
      arrival.valid = 1'b1;
      arrival.dropped = 1'b0;
      arrival.cls = class_t'(arriving % NumClasses);
      arrival.bitmap = port_mask_t'(1) << (arriving / NumClasses);
      @(posedge clk);
      #1 arrival.valid = 1'b0;
    end
    to_phase(PhDequeue);
    if (slot_index % 2 == 0 && slot_index < 2 * Queues) begin
      weight.head_change[slot_index/2/NumClasses][slot_index/2%NumClasses] = 1'b1;
      since[slot_index/2] = slot_index;
    end
    @(posedge clk);
    #1 weight.head_change = '0;

    // first slot with the override, counted from the slot in which the wait passes the limit
    for (int q = 0; q < Queues; q++) begin
      if (slot_index >= 2 * q + LagSlots && !found[q] && aged(q / NumClasses, q % NumClasses)) begin
        found[q] = 1'b1;
        seen[q] = slot_index - (since[q] + Limit + 1);
        check(seen[q] >= 0, $sformatf("queue %0d aged %0d slots early", q, -seen[q]));
      end
    end
  end

  worst = 0;
  for (int q = 0; q < Queues; q++) begin
    check(found[q] && seen[q] >= 0 && seen[q] <= AgeLagSlots, $sformatf(
          "queue %0d aged %0d slots after the limit, bound %0d", q, seen[q], AgeLagSlots));
    if (seen[q] > worst) worst = seen[q];
    weight.class_len[q/NumClasses][q%NumClasses] = '0;
  end
endtask

task automatic test_age_sweep();
  int worst;
  int worst_visited;
  age_sweep(1'b0, worst);
  age_sweep(1'b1, worst_visited);
  $display("age sweep: override at most %0d slots after the limit, %0d with a visit just before it (bound %0d)",
           worst, worst_visited, AgeLagSlots);
endtask

// rate of a queue with an arrival in every slot, climbing towards one cell
// per slot over many time constants
localparam int ClimbClass = 5;
localparam int ClimbLength = BiasLength;
localparam int ClimbHistory = 128;
localparam int ClimbWindow = LagSlots + 1;
localparam real ClimbTolerance = 0.01;

real climb_model[ClimbHistory];
int climb_output;
logic climb_measuring = 1'b0;
int climb_writes;
int climb_failures;
real climb_worst_state;
real climb_last_state;
real climb_last_model;

// every state write of the queue, against the model at its stamp
always @(posedge clk) begin
  if (climb_measuring && u_weight.g_lane[0].u_lane.write_enable
      && !u_weight.g_lane[0].u_lane.clearing_q
      && (int'(u_weight.g_lane[0].u_lane.write_entry)
          == climb_output * NumClasses + ClimbClass)) begin
    real stored;
    real expected;
    real error;
    stored = real'(u_weight.g_lane[0].u_lane.write_data.rate)
        / $pow(2.0, real'($bits(u_weight.g_lane[0].u_lane.write_data.rate)));
    expected = climb_model[int'(u_weight.g_lane[0].u_lane.write_data.stamp) % ClimbHistory];
    error = stored - expected;
    if (error < 0.0) error = -error;
    if (error / expected > climb_worst_state) climb_worst_state = error / expected;
    climb_writes++;
    climb_last_state = stored;
    climb_last_model = expected;
    if (error > expected * ClimbTolerance + 2.0 / 65536.0) begin
      climb_failures++;
      if (climb_failures <= 5) begin
        $display("climb: stored rate %f against %f at stamp %0d", stored, expected,
                 u_weight.g_lane[0].u_lane.write_data.stamp);
      end
    end
  end
end

// the queue must not have had an arrival before, so its rate starts at zero
task automatic climb_run(input int output_index, input logic [3:0] shift, input int slots);
  real rate;
  real worst_key;
  int key_checks;

  cfg.active.rate_shift = shift;
  rate = 0.0;
  worst_key = 0.0;
  key_checks = 0;
  climb_writes = 0;
  climb_failures = 0;
  climb_worst_state = 0.0;
  for (int index = 0; index < ClimbHistory; index++) climb_model[index] = 0.0;

  climb_output = output_index;
  weight.class_len[output_index][ClimbClass] = len_t'(ClimbLength);

  for (int slot_index = 0; slot_index < slots; slot_index++) begin
    to_phase(PhEnqueue);
    climb_measuring = 1'b1;
    arrival.valid = 1'b1;
    arrival.dropped = 1'b0;
    arrival.cls = class_t'(ClimbClass);
    arrival.bitmap = '0;
    arrival.bitmap[output_index] = 1'b1;
    rate = rate + (1.0 - rate) / real'(1 << shift);
    climb_model[int'(slot.slot_count) % ClimbHistory] = rate;
    @(posedge clk);
    #1 arrival.valid = 1'b0;
    to_phase(PhDequeue);

    // rate behind the key against the model window
    if (slot_index >= ClimbWindow) begin
      real rate_low;
      real rate_high;
      real key_low;
      real key_high;
      real observed;
      rate_low = 2.0;
      rate_high = 0.0;
      for (int age = 0; age < ClimbWindow; age++) begin
        real past;
        past = climb_model[(int'(slot.slot_count) - age + ClimbHistory) % ClimbHistory];
        if (past < rate_low) rate_low = past;
        if (past > rate_high) rate_high = past;
      end
      observed = key_log(weight.class_key[output_index][ClimbClass]);
      key_low = model_log(real'(ClimbLength), 0.0, rate_high * (1.0 + ClimbTolerance) + 2.0 / 65536.0, 1'b1)
          - 3.0 / 1024.0;
      key_high = model_log(real'(ClimbLength), 0.0, rate_low * (1.0 - ClimbTolerance) - 2.0 / 65536.0, 1'b0)
          + 3.0 / 1024.0;
      check(observed >= key_low && observed <= key_high, $sformatf(
            "climb k=%0d slot %0d key %f outside [%f, %f]", shift, slot_index, observed, key_low, key_high));
      key_checks++;
    end
  end
  climb_measuring = 1'b0;
  repeat (3) next_slot();

  check(climb_writes > slots / 4, $sformatf("climb k=%0d: %0d state writes", shift, climb_writes));
  check(climb_failures == 0, $sformatf("climb k=%0d: %0d of %0d state writes off the model by over %.2f%%",
        shift, climb_failures, climb_writes, 100.0 * ClimbTolerance));
  $display("climb k=%0d: %0d slots, %0d state writes, worst %.4f%% off the model, last write %.6f against %.6f",
           shift, slots, climb_writes, 100.0 * climb_worst_state, climb_last_state, climb_last_model);
endtask

task automatic test_climb();
  logic [3:0] saved_shift;
  logic [RateWidth-1:0] saved_floor;
  logic [AgeWidth-1:0] saved_age_limit;
  saved_shift = cfg.active.rate_shift;
  saved_floor = cfg.active.rate_floor;
  saved_age_limit = cfg.active.age_limit;
  cfg.active.rate_floor = 16'h0001;
  cfg.active.length_ceiling = NoCeiling;
  cfg.active.age_limit = 16'hFFFF;
  climb_run(1, 4'd12, 8 << 12);
  climb_run(2, 4'd10, 8 << 10);
  weight.class_len[1][ClimbClass] = '0;
  weight.class_len[2][ClimbClass] = '0;
  cfg.active.rate_shift = saved_shift;
  cfg.active.rate_floor = saved_floor;
  cfg.active.age_limit = saved_age_limit;
  cfg.active.length_ceiling = 5'd8;
  $display("climb: done");
endtask

// a head change clears the override in the next cycle, also with a visit of
// the queue in flight when the change arrives
task automatic test_age_clear();
  localparam int Queues = ((NumPorts < 8) ? NumPorts : 8) * NumClasses;
  localparam int Limit = 100;
  int kept;
  int unaged;

  cfg.active.age_limit = 16'(Limit);
  for (int q = 0; q < Queues; q++) weight.class_len[q/NumClasses][q%NumClasses] = len_t'(1);
  repeat (Limit + AgeLagSlots + 2) next_slot();

  kept = 0;
  unaged = 0;
  for (int q = 0; q < Queues; q++) begin
    if (!aged(q / NumClasses, q % NumClasses)) unaged++;
    if (q % 2 == 0) begin
      to_phase(PhEnqueue);
      arrival.valid = 1'b1;
      arrival.dropped = 1'b0;
      arrival.cls = class_t'(q % NumClasses);
      arrival.bitmap = port_mask_t'(1) << (q / NumClasses);
      @(posedge clk);
      #1 arrival.valid = 1'b0;
    end
    pulse_head(q / NumClasses, q % NumClasses);
    for (int cycle = 0; cycle < (LagSlots + 4) * SlotCycles; cycle++) begin
      if (aged(q / NumClasses, q % NumClasses)) kept++;
      @(posedge clk);
      #1;
    end
  end
  check(unaged == 0, $sformatf("%0d queues not aged before their head change", unaged));
  check(kept == 0, $sformatf("override seen in %0d cycles after a head change", kept));

  for (int q = 0; q < Queues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;
  $display("age clear: %0d queues, override kept in %0d cycles", Queues, kept);
endtask

// a served queue is visited in the first phase 1 after its head change, while
// every queue of the lane has pending arrivals
task automatic test_served_first();
  localparam int Queues = ((NumPorts < 8) ? NumPorts : 8) * NumClasses;
  localparam int Trials = 8;
  localparam int KeyDelay = 15;
  int late;
  int worst;

  cfg.active.rate_shift = 4'd8;
  cfg.active.length_ceiling = 5'd16;
  cfg.active.age_limit = 16'hFFFF;
  for (int q = 0; q < Queues; q++) weight.class_len[q/NumClasses][q%NumClasses] = len_t'(1);

  late = 0;
  worst = 0;
  for (int trial = -1; trial < Trials; trial++) begin
    int q;
    int output_index;
    int class_index;
    int slots;
    int due;
    int seen;
    real old_log;

    slots = (trial < 0) ? 300 : 2 * LagSlots;

    // one arrival per slot to every output, class by slot
    for (int slot_index = 0; slot_index < slots; slot_index++) begin
      to_phase(PhEnqueue);
      arrival.valid = 1'b1;
      arrival.dropped = 1'b0;
      arrival.cls = class_t'(slot_index % NumClasses);
      arrival.bitmap = '1;
      @(posedge clk);
      #1 arrival.valid = 1'b0;
    end
    if (trial < 0) continue;
    q = (trial * 19 + 5) % Queues;
    output_index = q / NumClasses;
    class_index = q % NumClasses;

    // dequeue step to twelve times the length
    to_phase(PhDequeue);
    old_log = key_log(weight.class_key[output_index][class_index]);
    weight.head_change[output_index][class_index] = 1'b1;
    weight.class_len[output_index][class_index] = len_t'(12);
    due = 1;
    while ((int'(slot.phase) + due) % SlotCycles != 1) due++;
    due += KeyDelay;
    seen = -1;
    for (int cycle = 1; cycle <= due + 4 * SlotCycles; cycle++) begin
      @(posedge clk);
      #1 weight.head_change = '0;
      if (seen < 0 && key_log(weight.class_key[output_index][class_index]) >= old_log + 3.0) seen = cycle;
    end
    if (seen < 0 || seen > due) late++;
    if (seen > worst) worst = seen;
    check(seen > 0 && seen <= due, $sformatf(
          "queue %0d showed its dequeue %0d cycles after the head change, bound %0d", q, seen, due));

    weight.class_len[output_index][class_index] = len_t'(1);
    pulse_head(output_index, class_index);
  end

  for (int q = 0; q < Queues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;
  $display("served first: %0d dequeues, latest key %0d cycles after the head change, %0d late", Trials,
           worst, late);
endtask

// lane model
localparam int StateWriteCycles = 8;

class lane_model;
  bit pending[LaneQueues];
  bit head[LaneQueues];
  bit waiting[LaneQueues];
  int wait_slot[LaneQueues];
  int busy_until[LaneQueues];
  int scan;
  int refresh_offset;
  int start_slot;
  int cycle;

  function void start(input int offset, input int slot_now);
    for (int q = 0; q < LaneQueues; q++) begin
      pending[q] = 1'b0;
      head[q] = 1'b0;
      waiting[q] = 1'b0;
      wait_slot[q] = 0;
      busy_until[q] = -1;
    end
    scan = -1;
    refresh_offset = offset;
    start_slot = slot_now;
    cycle = 0;
  endfunction

  function lane_model copy();
    lane_model twin;
    twin = new();
    twin.pending = pending;
    twin.head = head;
    twin.waiting = waiting;
    twin.wait_slot = wait_slot;
    twin.busy_until = busy_until;
    twin.scan = scan;
    twin.refresh_offset = refresh_offset;
    twin.start_slot = start_slot;
    twin.cycle = cycle;
    return twin;
  endfunction

  function int slot_of(input int cycle_value);
    return start_slot + cycle_value / SlotCycles;
  endfunction

  function int refresh_entry(input int slot_value);
    return ((slot_value + refresh_offset) % LaneQueues + LaneQueues) % LaneQueues;
  endfunction

  // a visit stays in flight up to its state write
  function bit ready(input int q);
    return cycle > busy_until[q];
  endfunction

  // -2 while the rotating position is unknown and more than one queue is ready
  function int first_pending();
    int found;
    int count;
    found = -1;
    count = 0;
    for (int step = 0; step < LaneQueues; step++) begin
      int q;
      q = (((scan < 0) ? 0 : scan) + step) % LaneQueues;
      if (ready(q) && (head[q] || pending[q])) begin
        if (found < 0) found = q;
        count++;
      end
    end
    if (scan < 0 && count > 1) return -2;
    return found;
  endfunction

  // oldest waiting head change, the rotating position breaking ties
  function int oldest_waiting();
    int found;
    int count;
    found = -1;
    count = 0;
    for (int step = 0; step < LaneQueues; step++) begin
      int q;
      q = (((scan < 0) ? 0 : scan) + step) % LaneQueues;
      if (ready(q) && waiting[q]) begin
        if (found < 0 || wait_slot[q] < wait_slot[found]) begin
          found = q;
          count = 1;
        end else if (wait_slot[q] == wait_slot[found]) begin
          count++;
        end
      end
    end
    if (scan < 0 && count > 1) return -2;
    return found;
  endfunction

  // visit of this cycle, -1 for none
  function int choose();
    int q;
    q = -1;
    if (cycle % SlotCycles == 0) begin
      q = refresh_entry(slot_of(cycle));
      if (!ready(q)) q = -1;
    end else begin
      if (cycle % SlotCycles == 1) q = oldest_waiting();
      if (q == -1) q = first_pending();
    end
    return q;
  endfunction

  // A visit takes the events of its own cycle. A head change stays recorded
  // for the rotation while a visit of its queue is in flight, but does not
  // wait for phase 1, because that visit samples the length after it.
  function int step(input bit arrive[LaneQueues], input bit change[LaneQueues]);
    int q;
    bit served;
    q = choose();
    served = q >= 0 && cycle % SlotCycles == 1 && waiting[q];
    if (q >= 0 && cycle % SlotCycles != 0 && !served) scan = (q + 1) % LaneQueues;
    if (q >= 0) begin
      pending[q] = 1'b0;
      head[q] = 1'b0;
      waiting[q] = 1'b0;
      busy_until[q] = cycle + StateWriteCycles;
    end
    for (int entry = 0; entry < LaneQueues; entry++) begin
      if (entry == q) continue;
      if (arrive[entry]) pending[entry] = 1'b1;
      if (change[entry]) begin
        head[entry] = 1'b1;
        if (ready(entry) && !waiting[entry]) begin
          waiting[entry] = 1'b1;
          wait_slot[entry] = slot_of(cycle);
        end
      end
    end
    cycle++;
    return q;
  endfunction
endclass

localparam int ModelRing = 16;

lane_model lane;
int lane_expected[ModelRing];
int lane_compared;
int lane_visits;
int lane_wrong;
string lane_first_wrong;

function automatic int lane_written();
  if (!u_weight.g_lane[0].u_lane.write_enable || u_weight.g_lane[0].u_lane.clearing_q) return -1;
  return int'(u_weight.g_lane[0].u_lane.write_entry);
endfunction

// start in phase 0 of a quiet lane; the refresh position is taken from the
// next refresh write, and the refreshes of the last eight cycles are in flight
task automatic lane_start();
  int offset;
  do begin
    @(posedge clk);
    #1;
  end while (!(int'(slot.phase) == 0 && lane_written() >= 0));
  offset = lane_written() - (int'(slot.slot_count) - StateWriteCycles / SlotCycles);
  lane = new();
  lane.start(offset, int'(slot.slot_count));
  for (int back = 1; back <= StateWriteCycles / SlotCycles; back++) begin
    lane.busy_until[lane.refresh_entry(int'(slot.slot_count) - back)] = StateWriteCycles - back * SlotCycles;
  end
  for (int index = 0; index < ModelRing; index++) lane_expected[index] = -1;
  lane_compared = 0;
  lane_visits = 0;
  lane_wrong = 0;
  lane_first_wrong = "";
endtask

// one clock, with the state write checked against the visit eight cycles back
task automatic lane_clock();
  bit arrive[LaneQueues];
  bit change[LaneQueues];
  int visit_cycle;
  int seen;
  int expected;

  for (int q = 0; q < LaneQueues; q++) begin
    arrive[q] = arrival.valid && arrival.bitmap[q/NumClasses] && (int'(arrival.cls) == q % NumClasses);
    change[q] = weight.head_change[q/NumClasses][q%NumClasses];
  end
  visit_cycle = lane.cycle;
  lane_expected[visit_cycle%ModelRing] = lane.step(arrive, change);

  @(posedge clk);
  #1;
  visit_cycle = lane.cycle - StateWriteCycles;
  if (visit_cycle < 0) return;
  seen = lane_written();
  expected = lane_expected[visit_cycle%ModelRing];
  if (expected == -2) return;
  lane_compared++;
  if (seen >= 0) lane_visits++;
  if (seen != expected) begin
    if (lane_wrong == 0) begin
      lane_first_wrong = $sformatf("slot %0d phase %0d visited queue %0d, expected %0d",
                                   lane.slot_of(visit_cycle), visit_cycle % SlotCycles, seen, expected);
    end
    lane_wrong++;
  end
endtask

// every other queue of the first lane shows one drop within the event lag,
// while a block of queues around a centre queue has a head change in every slot
task automatic test_scan_order();
  localparam int Queues = ((NumPorts < 8) ? NumPorts : 8) * NumClasses;
  localparam int HotSide = 8;
  localparam int Centre = Queues / 2 - 4;
  localparam int SettleSlots = 2 * AgeLagSlots;
  // a drop on an empty queue gives a backlog of 2^k times its rate, so the
  // key jumps to about k; half of it marks the visit, whatever the visit's lag
  localparam int ShownLog = 2048;
  localparam int QuietLog = 1024;
  logic hot[Queues];
  int order[Queues];
  slot_count_t event_slot[Queues];
  int seen[Queues];
  int cold;
  int next_event;
  int worst;
  int late;

  cfg.active.rate_shift = 4'd4;
  cfg.active.length_ceiling = 5'd8;
  cfg.active.age_limit = 16'hFFFF;
  for (int q = 0; q < Queues; q++) begin
    weight.class_len[q/NumClasses][q%NumClasses] = '0;
    hot[q] = (q != Centre) && (q >= Centre - HotSide) && (q <= Centre + HotSide);
  end

  // cold queues from just above the block, wrapping, the centre queue among them
  cold = 0;
  for (int step = 1; step <= Queues; step++) begin
    int q;
    q = (Centre + HotSide + step) % Queues;
    if (!hot[q]) begin
      order[cold] = q;
      seen[q] = -1;
      cold++;
    end
  end

  // quiet lane, then one arrival alone fixes the rotating position
  repeat (LagSlots + 2) next_slot();
  lane_start();
  while (int'(slot.phase) != PhEnqueue) lane_clock();
  arrival.valid = 1'b1;
  arrival.dropped = 1'b0;
  arrival.cls = class_t'((Centre + 1) % NumClasses);
  arrival.bitmap = port_mask_t'(1) << ((Centre + 1) / NumClasses);
  lane_clock();
  arrival.valid = 1'b0;
  while (int'(slot.phase) != 0) lane_clock();

  // head changes in the block only, until every cold key is quiet
  next_event = -SettleSlots;
  while (next_event < cold + LagSlots + 2) begin
    for (int phase = 0; phase < SlotCycles; phase++) begin
      if (int'(slot.phase) == PhEnqueue && next_event >= 0 && next_event < cold) begin
        arrival.valid = 1'b1;
        arrival.dropped = 1'b1;
        arrival.cls = class_t'(order[next_event] % NumClasses);
        arrival.bitmap = port_mask_t'(1) << (order[next_event] / NumClasses);
        event_slot[order[next_event]] = slot.slot_count;
      end
      if (int'(slot.phase) == PhDequeue) begin
        for (int q = 0; q < Queues; q++) weight.head_change[q/NumClasses][q%NumClasses] = hot[q];
      end
      lane_clock();
      arrival.valid = 1'b0;
      arrival.dropped = 1'b0;
      weight.head_change = '0;

      // first key with the backlog, counted in slots from the arrival
      for (int index = 0; index < cold && index < next_event; index++) begin
        int q;
        q = order[index];
        if (seen[q] < 0 && int'(weight.class_key[q/NumClasses][q%NumClasses][LogWidth-1:0]) >= ShownLog) begin
          seen[q] = int'(slot_count_t'(slot.slot_count - event_slot[q]));
        end
      end
    end

    if (next_event == -1) begin
      int loud;
      loud = 0;
      for (int index = 0; index < cold; index++) begin
        int q;
        q = order[index];
        if (int'(weight.class_key[q/NumClasses][q%NumClasses][LogWidth-1:0]) >= QuietLog) loud++;
      end
      check(loud == 0, $sformatf("scan order: %0d cold keys not quiet before their arrival", loud));
    end
    next_event++;
  end

  worst = 0;
  late = 0;
  for (int index = 0; index < cold; index++) begin
    int q;
    q = order[index];
    if (seen[q] < 0 || seen[q] > LagSlots) late++;
    if (seen[q] > worst) worst = seen[q];
    check(seen[q] >= 0 && seen[q] <= LagSlots, $sformatf(
          "scan order: queue %0d showed its drop %0d slots after the arrival, bound %0d", q, seen[q],
          LagSlots));
  end
  check(cold > 0, "scan order: no cold queue");
  check(lane_wrong == 0, $sformatf("scan order: %0d of %0d visits out of order, the first in %s",
                                   lane_wrong, lane_compared, lane_first_wrong));
  check(lane_compared >= (SettleSlots + cold) * SlotCycles, $sformatf(
        "scan order: %0d visits compared", lane_compared));
  $display("scan order: %0d queues with one drop beside %0d with a head change in every slot, latest key %0d slots after the arrival (bound %0d), %0d late",
           cold, 2 * HotSide, worst, LagSlots, late);
  $display("scan order: %0d cycles against the lane rules with %0d visits, %0d out of order",
           lane_compared, lane_visits, lane_wrong);
endtask

// stimulus of the lag case in one cycle: an arrival in every slot by class
// in turn, with the measured queue left out until its drop, and head changes
// that keep phase 1 off the queue at the rotating position
localparam int LaneOutputs = LaneQueues / NumClasses;
localparam bit ArrivalsKeepUp = (SlotCycles - 2) < LaneOutputs;
// far enough that the class of the target has had its next arrival when the rotation gets there
localparam int TargetReach = LaneQueues / 2 - 4;

typedef struct packed {
  int measured;
  int drop_slot;
  int head_slot;
  int pause_slot;
} lag_case_t;

typedef struct packed {
  logic valid;
  logic dropped;
  logic [7:0] cls;
  logic skip_measured;
} lag_arrival_t;

function automatic void lag_stimulus(input lane_model model, input lag_case_t lag_case,
                                     output lag_arrival_t event_arrival, output bit change[LaneQueues]);
  int slot_value;
  int phase;
  int measured;
  slot_value = model.slot_of(model.cycle);
  phase = model.cycle % SlotCycles;
  measured = lag_case.measured;
  event_arrival = '0;
  for (int q = 0; q < LaneQueues; q++) change[q] = 1'b0;

  // the class moves on where the queue visited in this cycle would get the arrival
  if (phase == PhEnqueue) begin
    event_arrival.valid = 1'b1;
    if (slot_value == lag_case.drop_slot) begin
      event_arrival.dropped = 1'b1;
      event_arrival.cls = 8'(measured % NumClasses);
    end else begin
      int visited;
      int class_index;
      visited = model.choose();
      class_index = slot_value % NumClasses;
      if (visited >= 0 && visited % NumClasses == class_index) class_index = (class_index + 1) % NumClasses;
      event_arrival.cls = 8'(class_index);
      event_arrival.skip_measured = class_index == measured % NumClasses;
    end
  end

  // one head change far ahead of the rotation where the arrivals keep the
  // rotation busy, else a head change on every queue; the measured queue can
  // get one alone in one of the two slots before its drop, and the pause slot gets none
  if (phase == PhDequeue && slot_value != lag_case.pause_slot) begin
    if (slot_value == lag_case.head_slot) begin
      change[measured] = 1'b1;
    end else if (ArrivalsKeepUp) begin
      for (int step = TargetReach; step < LaneQueues; step++) begin
        int q;
        q = ((model.scan < 0 ? 0 : model.scan) + step) % LaneQueues;
        if (q != measured) begin
          change[q] = 1'b1;
          break;
        end
      end
    end else begin
      for (int q = 0; q < LaneQueues; q++) change[q] = (q != measured);
    end
  end
endfunction

function automatic void lag_expand(input lag_arrival_t event_arrival, input int measured,
                                   output bit arrive[LaneQueues]);
  for (int q = 0; q < LaneQueues; q++) begin
    arrive[q] = event_arrival.valid && (q % NumClasses == int'(event_arrival.cls))
        && !(event_arrival.skip_measured && q == measured);
  end
endfunction

function automatic int lag_step(input lane_model model, input lag_case_t lag_case);
  lag_arrival_t event_arrival;
  bit arrive[LaneQueues];
  bit change[LaneQueues];
  lag_stimulus(model, lag_case, event_arrival, change);
  lag_expand(event_arrival, lag_case.measured, arrive);
  return model.step(arrive, change);
endfunction

// slots from the drop to the first cycle whose key can show it, as the rules
// of the lane place the visit, or -1 when the queue is not visited in time;
// the key is written fourteen cycles after the visit and read in the next cycle
function automatic int lag_predict(input lane_model start, input lag_case_t lag_case);
  lane_model model;
  int drop_cycle;
  model = start.copy();
  drop_cycle = (lag_case.drop_slot - model.start_slot) * SlotCycles + PhEnqueue;
  while (model.cycle < drop_cycle + (LagSlots + 4) * SlotCycles) begin
    int visit_cycle;
    int visited;
    visit_cycle = model.cycle;
    visited = lag_step(model, lag_case);
    if (visited == lag_case.measured && visit_cycle >= drop_cycle) begin
      return model.slot_of(visit_cycle + KeyCycles + 1) - lag_case.drop_slot;
    end
  end
  return -1;
endfunction

// the longest lag that the rules of the lane give one drop, searched on the
// model over every queue and one refresh period of drop slots, with the
// queue's own head change one or two slots before the drop or none, and the
// head changes paused for one slot around the drop or not, then run on the lane
task automatic test_drop_behind_rotation();
  localparam int SettleSlots = 2 * AgeLagSlots;
  localparam int QuietSlots = 64;
  localparam int ShownLog = 2048;
  localparam int QuietLog = 1024;
  int best;
  lag_case_t chosen;
  int seen;

  cfg.active.rate_shift = 4'd4;
  cfg.active.length_ceiling = 5'd8;
  cfg.active.age_limit = 16'hFFFF;
  for (int q = 0; q < LaneQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;

  // quiet lane, then one arrival alone fixes the rotating position
  repeat (SettleSlots) next_slot();
  lane_start();
  while (int'(slot.phase) != PhEnqueue) lane_clock();
  arrival.valid = 1'b1;
  arrival.dropped = 1'b0;
  arrival.cls = '0;
  arrival.bitmap = port_mask_t'(1);
  lane_clock();
  arrival.valid = 1'b0;
  while (int'(slot.phase) != 0) lane_clock();

  // search
  best = -1;
  chosen = '0;
  for (int q = 0; q < LaneQueues; q++) begin
    lane_model base;
    lag_case_t lag_case;
    base = lane.copy();
    lag_case.measured = q;
    lag_case.drop_slot = -1;
    lag_case.head_slot = -1;
    lag_case.pause_slot = -1;
    while (base.cycle < lane.cycle + (QuietSlots + LaneQueues) * SlotCycles) begin
      if (base.cycle % SlotCycles == 0 && base.cycle >= lane.cycle + QuietSlots * SlotCycles) begin
        for (int head_lead = 0; head_lead <= 2; head_lead++) begin
          for (int pause_offset = -2; pause_offset <= 1; pause_offset++) begin
            lag_case_t trial;
            int lag;
            trial = lag_case;
            trial.drop_slot = base.slot_of(base.cycle) + 2;
            trial.head_slot = (head_lead == 0) ? -1 : trial.drop_slot - head_lead;
            trial.pause_slot = (pause_offset < -1) ? -1 : trial.drop_slot + pause_offset;
            lag = lag_predict(base, trial);
            if (lag > best) begin
              best = lag;
              chosen = trial;
            end
          end
        end
      end
      void'(lag_step(base, lag_case));
    end
  end
  check(best > 0, "drop behind rotation: no placement found");
  check(best <= LagSlots, $sformatf(
        "drop behind rotation: the lane rules give queue %0d a lag of %0d slots, bound %0d", chosen.measured,
        best, LagSlots));

  // the chosen case on the lane
  seen = -1;
  while (seen < 0 && lane.slot_of(lane.cycle) < chosen.drop_slot + LagSlots + 4) begin
    lag_arrival_t event_arrival;
    bit change[LaneQueues];
    lag_stimulus(lane, chosen, event_arrival, change);
    if (lane.slot_of(lane.cycle) == chosen.drop_slot && lane.cycle % SlotCycles == PhEnqueue) begin
      check(queue_log(chosen.measured) < QuietLog, $sformatf(
            "drop behind rotation: queue %0d not quiet before its drop", chosen.measured));
    end
    arrival.valid = event_arrival.valid;
    arrival.dropped = event_arrival.dropped;
    arrival.cls = class_t'(event_arrival.cls);
    arrival.bitmap = '0;
    for (int output_index = 0; output_index < LaneOutputs; output_index++) begin
      arrival.bitmap[output_index] = !(event_arrival.skip_measured && output_index == chosen.measured / NumClasses);
    end
    for (int q = 0; q < LaneQueues; q++) weight.head_change[q/NumClasses][q%NumClasses] = change[q];
    lane_clock();
    arrival.valid = 1'b0;
    arrival.dropped = 1'b0;
    weight.head_change = '0;
    if (lane.slot_of(lane.cycle) >= chosen.drop_slot && queue_log(chosen.measured) >= ShownLog) begin
      seen = lane.slot_of(lane.cycle) - chosen.drop_slot;
    end
  end

  check(lane_wrong == 0, $sformatf("drop behind rotation: %0d of %0d visits out of order, the first in %s",
                                   lane_wrong, lane_compared, lane_first_wrong));
  check(seen == best, $sformatf(
        "drop behind rotation: queue %0d showed its drop %0d slots after the arrival (-1 for not within %0d), the lane rules give %0d",
        chosen.measured, seen, LagSlots + 3, best));
  check(seen >= 0 && seen <= LagSlots, $sformatf(
        "drop behind rotation: queue %0d showed its drop %0d slots after the arrival (-1 for not within %0d), bound %0d",
        chosen.measured, seen, LagSlots + 3, LagSlots));
  $display("drop behind rotation: queue %0d, drop in slot %0d, own head change in slot %0d, pause in slot %0d, shown %0d slots after it (lane rules %0d, bound %0d)",
           chosen.measured, chosen.drop_slot, chosen.head_slot, chosen.pause_slot, seen, best,
           LagSlots);
  $display("drop behind rotation: %0d cycles against the lane rules with %0d visits, %0d out of order",
           lane_compared, lane_visits, lane_wrong);
  for (int cycle = 0; cycle < 2 * AgeLagSlots * SlotCycles; cycle++) @(posedge clk);
endtask

// after one queue of the first lane is visited alone, two queues that get a
// drop in the same cycle are visited in rotating order from it, the queue
// sixteen entries after the one behind it before the queue just behind it
function automatic int queue_log(input int q);
  return int'(weight.class_key[q/NumClasses][q%NumClasses][LogWidth-1:0]);
endfunction

task automatic test_visit_order();
  localparam int Queues = ((NumPorts < 8) ? NumPorts : 8) * NumClasses;
  localparam int Positions = 4;
  localparam int Cases = 2 * Positions;
  localparam int Ahead = 2 * NumClasses;
  localparam int StateWriteCycles = 8;
  localparam int WriteSlots = StateWriteCycles / SlotCycles;
  localparam int SettleSlots = 2 * AgeLagSlots;
  localparam int ShownLog = 2048;
  localparam int QuietLog = 1024;
  int behind_list[Cases];
  int gap_list[Cases];
  int refresh_offset;
  int refresh_writes;
  int stray;
  int wrong;

  cfg.active.rate_shift = 4'd4;
  cfg.active.length_ceiling = 5'd8;
  cfg.active.age_limit = 16'hFFFF;
  for (int q = 0; q < Queues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;

  // the last case has the visited queue at entry 0, the two before it wrap the queue ahead
  behind_list[0] = 10;
  behind_list[1] = Queues - 5;
  behind_list[2] = Queues / 2 + 5;
  behind_list[3] = Queues - 1;

  // the refresh of the drop slot lies between the two queues, then past the
  // queue ahead, where a refresh that moved the rotating position would put
  // the queue behind first
  for (int index = 0; index < Cases; index++) begin
    behind_list[index] = behind_list[index%Positions];
    gap_list[index] = (index < Positions) ? Ahead / 2 : Ahead + Ahead / 2;
  end

  // refresh position against the slot count, from the state writes of a quiet lane
  repeat (SettleSlots) next_slot();
  refresh_offset = -1;
  refresh_writes = 0;
  stray = 0;
  for (int cycle = 0; cycle < (Queues + 2) * SlotCycles; cycle++) begin
    @(posedge clk);
    #1;
    if (u_weight.g_lane[0].u_lane.write_enable && !u_weight.g_lane[0].u_lane.clearing_q) begin
      int offset;
      offset = int'(u_weight.g_lane[0].u_lane.write_entry) - int'(slot.slot_count);
      offset = ((offset % Queues) + Queues) % Queues;
      if (refresh_offset < 0) refresh_offset = offset;
      else if (offset != refresh_offset) stray++;
      refresh_writes++;
    end
  end
  check(refresh_writes >= Queues + 1 && stray == 0, $sformatf(
        "visit order: %0d refresh writes in %0d slots of a quiet lane, %0d out of order",
        refresh_writes,
        Queues + 2,
        stray
        ));

  wrong = 0;
  for (int index = 0; index < Cases; index++) begin
    int behind;
    int gap;
    int visited;
    int ahead;
    int wait_slots;
    slot_count_t event_slot;
    int visited_write;
    int behind_write;
    int ahead_write;
    int behind_seen;
    int ahead_seen;
    int behind_slots;
    int ahead_slots;
    logic visited_first;
    logic shown;
    logic in_order;

    behind  = behind_list[index];
    gap     = gap_list[index];
    visited = (behind + 1) % Queues;
    ahead   = (behind + Ahead) % Queues;

    // the drops go in the slot whose refresh is gap entries after the queue behind
    to_phase(PhEnqueue);
    wait_slots = behind + gap - refresh_offset - WriteSlots - int'(slot.slot_count) - 4;
    wait_slots = 4 + ((wait_slots % Queues) + Queues) % Queues;
    event_slot = slot_count_t'(int'(slot.slot_count) + wait_slots);
    while (slot.slot_count != slot_count_t'(event_slot - 2)) to_phase(PhEnqueue);
    check(queue_log(behind) < QuietLog && queue_log(ahead) < QuietLog, $sformatf(
          "visit order: queues %0d and %0d not quiet before their drops", behind, ahead));

    // the visited queue alone, then both drops in one arrival two slots later
    visited_write = -1;
    behind_write = -1;
    ahead_write = -1;
    behind_seen = -1;
    ahead_seen = -1;
    behind_slots = -1;
    ahead_slots = -1;
    for (int cycle = 0; cycle < (LagSlots + 3) * SlotCycles; cycle++) begin
      if (int'(slot.phase) == PhEnqueue && slot.slot_count == slot_count_t'(event_slot - 2)) begin
        arrival.valid = 1'b1;
        arrival.dropped = 1'b0;
        arrival.cls = class_t'(visited % NumClasses);
        arrival.bitmap = port_mask_t'(1) << (visited / NumClasses);
      end
      if (int'(slot.phase) == PhEnqueue && slot.slot_count == event_slot) begin
        arrival.valid = 1'b1;
        arrival.dropped = 1'b1;
        arrival.cls = class_t'(behind % NumClasses);
        arrival.bitmap = port_mask_t'(1) << (behind / NumClasses);
        arrival.bitmap[ahead/NumClasses] = 1'b1;
      end
      @(posedge clk);
      #1;
      arrival.valid   = 1'b0;
      arrival.dropped = 1'b0;

      if (u_weight.g_lane[0].u_lane.write_enable && !u_weight.g_lane[0].u_lane.clearing_q) begin
        int entry;
        entry = int'(u_weight.g_lane[0].u_lane.write_entry);
        if (entry == visited && visited_write < 0) visited_write = cycle;
        if (entry == behind && behind_write < 0) behind_write = cycle;
        if (entry == ahead && ahead_write < 0) ahead_write = cycle;
      end
      if (behind_seen < 0 && queue_log(behind) >= ShownLog) begin
        behind_seen  = cycle;
        behind_slots = int'(slot_count_t'(slot.slot_count - event_slot));
      end
      if (ahead_seen < 0 && queue_log(ahead) >= ShownLog) begin
        ahead_seen  = cycle;
        ahead_slots = int'(slot_count_t'(slot.slot_count - event_slot));
      end
    end

    visited_first = visited_write >= 0 && (behind_write < 0 || visited_write < behind_write);
    if (ahead_write >= 0 && visited_write >= ahead_write) visited_first = 1'b0;
    check(visited_first, $sformatf(
          "visit order: queue %0d written at cycle %0d, queues %0d and %0d at %0d and %0d",
          visited,
          visited_write,
          ahead,
          behind,
          ahead_write,
          behind_write
          ));
    shown = ahead_seen >= 0 && ahead_slots <= LagSlots;
    if (behind_seen < 0 || behind_slots > LagSlots) shown = 1'b0;
    check(shown, $sformatf(
          "visit order: drops on queues %0d and %0d shown after %0d and %0d slots, bound %0d",
          ahead,
          behind,
          ahead_slots,
          behind_slots,
          LagSlots
          ));
    in_order = ahead_seen >= 0 && behind_seen >= 0 && ahead_seen < behind_seen;
    if (!in_order) wrong++;
    check(in_order, $sformatf(
          "visit order: after queue %0d, queue %0d shown at cycle %0d and queue %0d at cycle %0d",
          visited,
          ahead,
          ahead_seen,
          behind,
          behind_seen
          ));
    $display("visit order: after queue %0d, refresh at queue %0d, queue %0d shown %0d cycles ahead of queue %0d",
             visited, (behind + gap) % Queues, ahead, behind_seen - ahead_seen, behind);
  end
  $display("visit order: %0d cases, %0d out of rotating order", Cases, wrong);
endtask
