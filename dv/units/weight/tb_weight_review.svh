localparam int ReviewOutputs = (NumPorts < 8) ? NumPorts : 8;
localparam int ReviewQueues = ReviewOutputs * NumClasses;
localparam int HeadPhase = (PhDequeue + 1) % SlotCycles;
localparam int ServedPhase = 1;
localparam int ClassKeyCycles = 15;
localparam int ScanSlots = FreeSlots + (ReviewQueues + SlotCycles - 3) / (SlotCycles - 2) - 1;
localparam int StoredRateBits = RateWidth + 8;

function automatic int lane_scan();
  return int'(u_weight.g_lane[0].u_lane.scan_q);
endfunction

function automatic logic lane_in_flight(input int q);
  return u_weight.g_lane[0].u_lane.in_flight[q];
endfunction

function automatic logic lane_visiting(input int q);
  return u_weight.g_lane[0].u_lane.visit && !u_weight.g_lane[0].u_lane.clearing_q
      && (int'(u_weight.g_lane[0].u_lane.visit_entry) == q);
endfunction

function automatic logic lane_writes(input int q);
  return u_weight.g_lane[0].u_lane.write_enable && !u_weight.g_lane[0].u_lane.clearing_q
      && (int'(u_weight.g_lane[0].u_lane.write_entry) == q);
endfunction

function automatic int voq_log(input int output_index);
  return int'(sched.voq_key[0][output_index][LogWidth-1:0]);
endfunction

// cycles from a head change to the first phase 1 after it
function automatic int cycles_to_served(input int phase);
  int cycles;
  cycles = (ServedPhase - phase + SlotCycles) % SlotCycles;
  return (cycles == 0) ? SlotCycles : cycles;
endfunction

// rate of the recurrence at slot e on a quiet queue, after one arrival in slot f
// or after arrivals in the listed slots
function automatic real single_rate(input slot_count_t e, input slot_count_t f, input int shift);
  int span;
  real gain;
  span = int'($signed(slot_count_t'(e - f)));
  if (span < 0) return 0.0;
  gain = 1.0 / real'(1 << shift);
  return gain * $pow(1.0 - gain, real'(span));
endfunction

function automatic real listed_rate(input slot_count_t e, input slot_count_t arrivals[$], input int shift);
  real sum;
  sum = 0.0;
  foreach (arrivals[index]) sum += single_rate(e, arrivals[index], shift);
  return sum;
endfunction

function automatic logic rate_close(input real seen, input real expected);
  real error;
  error = seen - expected;
  if (error < 0.0) error = -error;
  return error <= 0.01 * expected + 2.0 / 65536.0;
endfunction

function automatic real written_rate();
  return real'(u_weight.g_lane[0].u_lane.write_data.rate) / real'(64'd1 << StoredRateBits);
endfunction

// busy stream, one arrival per slot to every output, class by slot
task automatic drive_busy(input int skip_class, input int skip_output);
  if (int'(slot.phase) != PhEnqueue) return;
  arrival.valid = 1'b1;
  arrival.dropped = 1'b0;
  arrival.cls = class_t'(slot.slot_count % NumClasses);
  arrival.bitmap = '1;
  if (int'(arrival.cls) == skip_class) begin
    if (skip_output < 0) arrival.valid = 1'b0;
    else arrival.bitmap[skip_output] = 1'b0;
  end
endtask

// a fanout-2 dequeue with one queue behind the rotating position, then one
// unicast dequeue per slot just ahead of it, with every queue of the first
// lane busy; each served key must follow the bound of the oldest-first rule
function automatic int length_level(input int q, input real base_log);
  real rise;
  rise = key_log(weight.class_key[q/NumClasses][q%NumClasses]) - base_log;
  if (rise < 1.2) return 0;
  if (rise < 3.6) return 1;
  return 2;
endfunction

task automatic test_served_first_backlog();
  localparam int Trials = 4;
  localparam int ServedSlots = 12;
  localparam int Events = ServedSlots + 1;
  localparam int Lengths[3] = '{1, 5, 30};
  // far enough ahead that the rotation leaves the queue to phase 1
  localparam int Ahead = 2 * (SlotCycles - 2) + 2;
  tier_t saved_tier[NumClasses];
  int worst_excess;
  int worst_class;
  int late;
  int voq_checked;

  for (int c = 0; c < NumClasses; c++) begin
    saved_tier[c] = cfg.active.class_tier[c];
    cfg.active.class_tier[c] = '0;
  end
  cfg.active.rate_shift = 4'd8;
  cfg.active.length_ceiling = 5'd16;
  cfg.active.age_limit = 16'hFFFF;
  for (int q = 0; q < ReviewQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = len_t'(Lengths[0]);

  for (int cycle = 0; cycle < 300 * SlotCycles; cycle++) begin
    drive_busy(-1, -1);
    @(posedge clk);
    #1 arrival.valid = 1'b0;
  end

  worst_excess = -1000;
  worst_class = 0;
  late = 0;
  voq_checked = 0;
  for (int trial = 0; trial < Trials; trial++) begin
    int event_queue[Events];
    int event_cycle[Events];
    int event_level[Events];
    int event_due[Events];
    int event_seen[Events];
    key_t event_key[Events];
    logic event_voq[Events];
    int latest_level[ReviewQueues];
    logic waiting[ReviewQueues];
    real base_log[ReviewQueues];
    int events;
    int served;
    int first_queue;
    int second_queue;

    for (int q = 0; q < ReviewQueues; q++) begin
      latest_level[q] = 0;
      waiting[q] = 1'b0;
      base_log[q] = key_log(weight.class_key[q/NumClasses][q%NumClasses]);
    end
    events = 0;
    served = 0;
    first_queue = -1;
    second_queue = -1;

    while (int'(slot.phase) != HeadPhase) begin
      drive_busy(-1, -1);
      @(posedge clk);
      #1 arrival.valid = 1'b0;
    end

    for (int cycle = 0; cycle < (ServedSlots + ScanSlots + 8) * SlotCycles; cycle++) begin
      int picks[$];
      int levels[$];

      picks.delete();
      levels.delete();

      // waiting head changes, by the lane's visits and length samples
      for (int q = 0; q < ReviewQueues; q++) begin
        if (lane_visiting(q) || lane_writes(q)) waiting[q] = 1'b0;
      end

      // this slot's dequeues: a fanout-2 cell, the second queue again two
      // slots later, otherwise the first free queue ahead of the rotation
      if (int'(slot.phase) == HeadPhase && served < ServedSlots) begin
        if (served == 0) begin
          for (int step = 1; step < ReviewQueues && first_queue < 0; step++) begin
            int q;
            q = (lane_scan() - step + ReviewQueues) % ReviewQueues;
            if (!lane_in_flight(q)) first_queue = q;
          end
          for (int step = 0; step < ReviewOutputs && second_queue < 0; step++) begin
            int q;
            q = (((first_queue / NumClasses) + ReviewOutputs / 2 + step) % ReviewOutputs) * NumClasses
                + first_queue % NumClasses;
            if (q != first_queue && !lane_in_flight(q)) second_queue = q;
          end
          check(first_queue >= 0 && second_queue >= 0, $sformatf(
                "served first backlog: no queues for the fanout-2 cell (%0d and %0d)", first_queue,
                second_queue));
          picks.push_back(first_queue);
          levels.push_back(1);
          picks.push_back(second_queue);
          levels.push_back(2);
        end else if (served == 2) begin
          picks.push_back(second_queue);
          levels.push_back(1);
        end else begin
          int pick;
          pick = -1;
          for (int pass = 0; pass < 2 && pick < 0; pass++) begin
            for (int step = Ahead; step < ReviewQueues && pick < 0; step++) begin
              int q;
              logic output_free;
              q = (lane_scan() + step) % ReviewQueues;
              output_free = 1'b1;
              for (int c = 0; c < NumClasses; c++) begin
                if (latest_level[(q/NumClasses)*NumClasses+c] != 0) output_free = 1'b0;
              end
              if (q != first_queue && latest_level[q] == 0 && !lane_in_flight(q) && (output_free || pass == 1)) begin
                pick = q;
              end
            end
          end
          picks.push_back(pick);
          levels.push_back(1);
        end

        foreach (picks[index]) begin
          int q;
          int others;
          logic output_free;
          q = picks[index];

          // head changes ahead of this one, waiting from an earlier slot or of this slot
          others = 0;
          for (int other = 0; other < ReviewQueues; other++) begin
            logic same_slot;
            same_slot = 1'b0;
            foreach (picks[second]) if (picks[second] == other) same_slot = 1'b1;
            if (other != q && (waiting[other] || same_slot)) others++;
          end

          output_free = 1'b1;
          for (int c = 0; c < NumClasses; c++) begin
            if (latest_level[(q/NumClasses)*NumClasses+c] != 0) output_free = 1'b0;
          end
          event_queue[events] = q;
          event_cycle[events] = cycle;
          event_level[events] = levels[index];
          event_seen[events] = -1;
          event_voq[events] = output_free;
          event_due[events] = cycles_to_served(HeadPhase) + SlotCycles * others + ClassKeyCycles;
          if (event_due[events] > LagSlots * SlotCycles) event_due[events] = LagSlots * SlotCycles;
          events++;
          latest_level[q] = levels[index];
          weight.head_change[q/NumClasses][q%NumClasses] = 1'b1;
          weight.class_len[q/NumClasses][q%NumClasses] = len_t'(Lengths[levels[index]]);
          if (!lane_visiting(q) && !lane_writes(q)) waiting[q] = 1'b1;
        end
        served++;
      end

      drive_busy(-1, -1);
      @(posedge clk);
      #1;
      arrival.valid = 1'b0;
      weight.head_change = '0;

      // a key shows a head change once it reflects its length or a later one,
      // and the voq key follows one cycle after the class key
      for (int index = 0; index < events; index++) begin
        int q;
        q = event_queue[index];
        if (event_seen[index] >= 0) begin
          if (event_voq[index] && cycle + 1 - event_cycle[index] == event_seen[index] + 1) begin
            voq_checked++;
            check(sched.voq_key[0][q/NumClasses] >= event_key[index], $sformatf(
                  "served first backlog: voq key of output %0d below the class key of queue %0d one cycle after it",
                  q / NumClasses, q));
          end
          continue;
        end
        if (length_level(q, base_log[q]) == event_level[index] || length_level(q, base_log[q]) == latest_level[q]) begin
          event_seen[index] = cycle + 1 - event_cycle[index];
          event_key[index] = weight.class_key[q/NumClasses][q%NumClasses];
        end
      end
    end

    for (int index = 0; index < events; index++) begin
      int seen;
      int due;
      seen = event_seen[index];
      due = event_due[index];
      if (seen < 0 || seen > due) late++;
      if (seen - due > worst_excess) worst_excess = seen - due;
      if (seen > worst_class) worst_class = seen;
      check(seen > 0 && seen <= due, $sformatf(
            "served first backlog: queue %0d showed its head change %0d cycles after it, bound %0d (fanout-2 cell on queues %0d and %0d)",
            event_queue[index], seen, due, first_queue, second_queue));
    end

    // lengths back to one, then every key quiet again
    for (int q = 0; q < ReviewQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = len_t'(Lengths[0]);
    for (int cycle = 0; cycle < (AgeLagSlots + 2) * SlotCycles; cycle++) begin
      drive_busy(-1, -1);
      @(posedge clk);
      #1 arrival.valid = 1'b0;
    end
  end

  check(voq_checked > 0, "served first backlog: no voq key checked");
  for (int c = 0; c < NumClasses; c++) cfg.active.class_tier[c] = saved_tier[c];
  for (int q = 0; q < ReviewQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;
  $display("served first backlog: %0d trials, latest class key %0d cycles after its head change, at most %0d cycles against the bound, %0d late, %0d voq keys checked",
           Trials, worst_class, worst_excess, late, voq_checked);
endtask

// a queue visited in phase 1 for its head change gets an arrival while the
// visit is in flight, and the rotation passes it; the arrival must still reach
// the visit and the voq key within the lag bound, at the rate of the recurrence
task automatic test_rotation_passes_in_flight();
  localparam int Shift = 4;
  localparam int Alignments = 2;
  localparam int Cases = 24;
  localparam int QuietOutput = 1;
  localparam int RestSlots = 160;
  // the class key of a queue of length one at the floor, and the drop that an
  // arrival at 2^-k cells per slot makes in it
  localparam int QuietLog = 10 * 1024;
  localparam int Dropped = 3072;
  slot_count_t arrival_slots[NumClasses][$];
  int last_arrival[NumClasses];
  int passed_pending;
  int worst_visit;
  int worst_key;
  int bad;
  int slots;

  cfg.active.rate_shift = 4'(Shift);
  cfg.active.length_ceiling = 5'd16;
  cfg.active.rate_floor = 16'h0040;
  cfg.active.age_limit = 16'hFFFF;
  for (int q = 0; q < ReviewQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = len_t'(1);

  // every queue busy but those of the quiet output, which decay to zero
  for (int cycle = 0; cycle < 400 * SlotCycles; cycle++) begin
    drive_busy(-1, -1);
    arrival.bitmap[QuietOutput] = 1'b0;
    @(posedge clk);
    #1 arrival.valid = 1'b0;
  end

  for (int c = 0; c < NumClasses; c++) last_arrival[c] = -RestSlots;
  slots = 0;
  passed_pending = 0;
  worst_visit = 0;
  worst_key = 0;
  bad = 0;
  for (int index = 0; index < Cases; index++) begin
    int q;
    int alignment;
    int distance;
    int served_visit;
    int arrival_cycle;
    int next_visit;
    int key_seen;
    int writes;
    int old_log;
    int class_seen;
    key_t expected_voq;
    int cycle;
    logic passed;
    slot_count_t arrival_slot;

    // a rested queue of the quiet output at the given distance from the rotating position
    alignment = 1 + index % Alignments;
    distance = 2 + (index / Alignments) % 12;
    q = -1;
    cycle = 0;
    while (q < 0 && cycle < 4 * RestSlots * SlotCycles) begin
      if (int'(slot.phase) == HeadPhase) begin
        int candidate;
        candidate = (lane_scan() + distance) % ReviewQueues;
        if (candidate / NumClasses == QuietOutput && slots - last_arrival[candidate%NumClasses] >= RestSlots
            && !lane_in_flight(candidate)) begin
          q = candidate;
        end
      end
      if (q < 0) begin
        drive_busy(-1, -1);
        arrival.bitmap[QuietOutput] = 1'b0;
        @(posedge clk);
        #1 arrival.valid = 1'b0;
        cycle++;
        if (int'(slot.phase) == 0) slots++;
      end
    end
    check(q >= 0, $sformatf("rotation passes in flight: no rested queue %0d queues ahead of the rotation",
                            distance));
    if (q < 0) continue;

    weight.head_change[QuietOutput][q%NumClasses] = 1'b1;

    served_visit = -1;
    arrival_cycle = -1;
    next_visit = -1;
    key_seen = -1;
    writes = 0;
    passed = 1'b0;
    old_log = -1;
    class_seen = -1;
    expected_voq = '0;
    arrival_slot = '0;
    cycle = 0;
    while (cycle < (ScanSlots + LagSlots + 8) * SlotCycles && key_seen < 0) begin
      int scan_before;
      scan_before = lane_scan();
      if (lane_visiting(q)) begin
        if (served_visit < 0) served_visit = cycle;
        else if (next_visit < 0) next_visit = cycle;
      end

      // a rotation visit past q while q waits with its visit in flight
      if (arrival_cycle >= 0 && lane_in_flight(q) && u_weight.g_lane[0].u_lane.dirty[q]
          && u_weight.g_lane[0].u_lane.visit && int'(slot.phase) != 0) begin
        int behind;
        int ahead;
        behind = (q - scan_before + ReviewQueues) % ReviewQueues;
        ahead = (int'(u_weight.g_lane[0].u_lane.visit_entry) - q + ReviewQueues) % ReviewQueues;
        if (behind < ReviewQueues / 2 && ahead > 0 && ahead < ReviewQueues / 2) passed = 1'b1;
      end

      // every state write of q against the recurrence at its stamp
      if (lane_writes(q) && arrival_cycle >= 0) begin
        real expected;
        real written;
        expected = listed_rate(u_weight.g_lane[0].u_lane.write_data.stamp, arrival_slots[q%NumClasses], Shift);
        written = written_rate();
        writes++;
        check(rate_close(written, expected), $sformatf(
              "rotation passes in flight: queue %0d wrote rate %f at stamp %0d, recurrence %f",
              q, written, u_weight.g_lane[0].u_lane.write_data.stamp, expected));
      end

      drive_busy(-1, -1);
      arrival.bitmap[QuietOutput] = 1'b0;
      if (served_visit >= 0 && arrival_cycle < 0 && int'(slot.phase) == PhEnqueue
          && cycle >= served_visit + alignment * SlotCycles) begin
        arrival.valid = 1'b1;
        arrival.dropped = 1'b0;
        arrival.cls = class_t'(q % NumClasses);
        arrival.bitmap = port_mask_t'(1) << QuietOutput;
        arrival_cycle = cycle;
        arrival_slot = slot.slot_count;
        arrival_slots[q%NumClasses].push_back(arrival_slot);
        last_arrival[q%NumClasses] = slots;
      end

      @(posedge clk);
      #1;
      arrival.valid = 1'b0;
      weight.head_change = '0;
      cycle++;
      if (int'(slot.phase) == 0) slots++;
      if (cycle == 1) old_log = int'(weight.class_key[QuietOutput][q%NumClasses][LogWidth-1:0]);

      // the voq key one cycle after the class key, the largest key of the non-empty classes
      if (class_seen >= 0) begin
        check(sched.voq_key[0][QuietOutput] == expected_voq, $sformatf(
              "rotation passes in flight: voq key %0h one cycle after the class key of queue %0d, expected %0h",
              sched.voq_key[0][QuietOutput], q, expected_voq));
        key_seen = int'(slot_count_t'(slot.slot_count - arrival_slot));
      end else if (arrival_cycle >= 0
                   && int'(weight.class_key[QuietOutput][q%NumClasses][LogWidth-1:0]) <= old_log - Dropped) begin
        class_seen = cycle;
        expected_voq = '0;
        for (int c = 0; c < NumClasses; c++) begin
          if (weight.class_len[QuietOutput][c] != '0 && weight.class_key[QuietOutput][c] > expected_voq) begin
            expected_voq = weight.class_key[QuietOutput][c];
          end
        end
      end
    end

    if (passed) passed_pending++;
    check(old_log >= QuietLog - 512, $sformatf(
          "rotation passes in flight: queue %0d not at rest before its arrival (key %0d)", q, old_log));
    check(served_visit >= 0 && served_visit <= cycles_to_served(HeadPhase), $sformatf(
          "rotation passes in flight: queue %0d not visited in the phase 1 after its head change", q));
    check(next_visit > served_visit + StateWriteCycles, $sformatf(
          "rotation passes in flight: queue %0d visited again at cycle %0d, its visit at %0d still in flight",
          q, next_visit, served_visit));
    check(next_visit >= 0 && (next_visit - arrival_cycle) / SlotCycles <= ScanSlots, $sformatf(
          "rotation passes in flight: queue %0d visited %0d cycles after its arrival, bound %0d slots",
          q, next_visit - arrival_cycle, ScanSlots));
    check(key_seen >= 0 && key_seen <= LagSlots, $sformatf(
          "rotation passes in flight: voq key of queue %0d showed the arrival %0d slots after it, bound %0d",
          q, key_seen, LagSlots));
    check(writes > 0, $sformatf("rotation passes in flight: no state write of queue %0d after its arrival", q));
    if (key_seen < 0 || key_seen > LagSlots) bad++;
    if (next_visit - arrival_cycle > worst_visit) worst_visit = next_visit - arrival_cycle;
    if (key_seen > worst_key) worst_key = key_seen;
    $display("rotation passes in flight: queue %0d %0d ahead, arrival %0d slots after its visit, %s, visited again after %0d cycles, voq key after %0d slots",
             q, distance, alignment, passed ? "passed in flight" : "not passed in flight", next_visit - arrival_cycle,
             key_seen);
  end

  // with S = 8 the arrival after a phase 1 visit meets its last cycle in flight,
  // so no arrival can wait while the rotation passes
  if (SlotCycles < StateWriteCycles) begin
    check(passed_pending > 0, "rotation passes in flight: the rotation never passed a queue in flight");
  end
  for (int q = 0; q < ReviewQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;
  $display("rotation passes in flight: %0d cases, %0d passed in flight, visit at most %0d cycles and voq key %0d slots after the arrival (bounds %0d and %0d slots), %0d late",
           Cases, passed_pending, worst_visit, worst_key, ScanSlots, LagSlots, bad);
endtask

// one arrival on a quiet queue with a visit of the queue in each phase of the
// arrival's slot; a visit at or after the enqueue phase takes the arrival
task automatic test_visit_at_enqueue();
  localparam int Shift = 4;
  logic used[ReviewQueues];
  int others[$];
  int wrong;

  cfg.active.rate_shift = 4'(Shift);
  cfg.active.length_ceiling = 5'd16;
  cfg.active.age_limit = 16'hFFFF;
  for (int q = 0; q < ReviewQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;
  repeat (400) next_slot();

  wrong = 0;
  used = '{default: 1'b0};
  for (int phase = 0; phase < SlotCycles; phase++) begin
    int q;
    int visit_phase;
    int visit_arrivals;
    int visit_interval;
    int visit_span;
    int writes;
    int read_count;
    logic visited;
    logic first_write;
    slot_count_t arrival_slot;
    slot_count_t expected_stamp;

    // the queue and its slot, the refresh for phase 0
    others.delete();
    q = -1;
    if (phase == 0) begin
      do begin
        to_phase(0);
      end while (int'(u_weight.g_lane[0].u_lane.refresh_q) != (phase * 5 + 3) % ReviewQueues);
      q = (phase * 5 + 3) % ReviewQueues;
    end else begin
      int refresh;
      to_phase(0);
      refresh = int'(u_weight.g_lane[0].u_lane.refresh_q);
      q = lane_scan();
      while (others.size() < phase - PhEnqueue - 1 || used[q] || (refresh - q + ReviewQueues) % ReviewQueues <= 2) begin
        if (others.size() < phase - PhEnqueue - 1 && (refresh - q + ReviewQueues) % ReviewQueues > 2) begin
          others.push_back(q);
        end
        q = (q + 1) % ReviewQueues;
      end
      if (phase == ServedPhase) begin
        weight.head_change[q/NumClasses][q%NumClasses] = 1'b1;
        @(posedge clk);
        #1 weight.head_change = '0;
      end else begin
        to_phase(PhEnqueue);
      end
    end
    used[q] = 1'b1;
    arrival_slot = slot.slot_count;
    expected_stamp = (phase >= PhEnqueue) ? arrival_slot : arrival_slot - slot_count_t'(1);

    visited = 1'b0;
    first_write = 1'b1;
    writes = 0;
    visit_arrivals = -1;
    visit_interval = -1;
    visit_span = -1;
    read_count = 0;
    for (int cycle = 0; cycle < (ReviewQueues + 8) * SlotCycles; cycle++) begin
      // queues ahead of q in rotation order fill the phases before the visit
      if (phase > PhEnqueue && int'(slot.phase) == PhEnqueue && slot.slot_count == arrival_slot) begin
        foreach (others[index]) weight.head_change[others[index]/NumClasses][others[index]%NumClasses] = 1'b1;
      end
      if (int'(slot.phase) == PhEnqueue && slot.slot_count == arrival_slot) begin
        arrival.valid = 1'b1;
        arrival.dropped = 1'b0;
        arrival.cls = class_t'(q % NumClasses);
        arrival.bitmap = port_mask_t'(1) << (q / NumClasses);
      end
      if (lane_visiting(q) && slot.slot_count == arrival_slot && int'(slot.phase) == phase) visited = 1'b1;

      // interval and span of every read of q
      if (u_weight.g_lane[0].u_lane.stage_valid_q[0]
          && int'(u_weight.g_lane[0].u_lane.stage_entry_q[0]) == q) begin
        int interval;
        int span;
        int arrivals;
        interval = int'(u_weight.g_lane[0].u_lane.interval_full);
        span = int'(u_weight.g_lane[0].u_lane.span_full);
        arrivals = int'(u_weight.g_lane[0].u_lane.arrivals_1_q);
        if (read_count == 0) begin
          visit_arrivals = arrivals;
          visit_interval = interval;
          visit_span = span;
        end
        read_count++;
        check(arrivals == 0 || span <= interval, $sformatf(
              "visit at enqueue: phase %0d read of queue %0d with span %0d over an interval of %0d",
              phase, q, span, interval));
      end

      // every state write of q against the recurrence, the first at its stamp
      if (lane_writes(q)) begin
        real expected;
        real written;
        expected = single_rate(u_weight.g_lane[0].u_lane.write_data.stamp, arrival_slot, Shift);
        written = written_rate();
        writes++;
        check(rate_close(written, expected), $sformatf(
              "visit at enqueue: phase %0d write of queue %0d with rate %f at stamp %0d, recurrence %f",
              phase, q, written, u_weight.g_lane[0].u_lane.write_data.stamp, expected));
        if (first_write) begin
          check(u_weight.g_lane[0].u_lane.write_data.stamp == expected_stamp, $sformatf(
                "visit at enqueue: phase %0d visit of queue %0d stamped %0d, expected %0d", phase, q,
                u_weight.g_lane[0].u_lane.write_data.stamp, expected_stamp));
        end
        first_write = 1'b0;
      end

      @(posedge clk);
      #1;
      arrival.valid = 1'b0;
      weight.head_change = '0;
    end

    check(visited, $sformatf("visit at enqueue: queue %0d not visited in phase %0d of its arrival's slot", q,
                             phase));
    check(writes >= 2, $sformatf("visit at enqueue: %0d state writes of queue %0d", writes, q));
    check(visit_arrivals == ((phase >= PhEnqueue) ? 1 : 0), $sformatf(
          "visit at enqueue: visit in phase %0d took %0d arrivals", phase, visit_arrivals));
    if (!visited || visit_arrivals != ((phase >= PhEnqueue) ? 1 : 0)) wrong++;
    $display("visit at enqueue: phase %0d, queue %0d, %0d arrivals taken, interval %0d, span %0d, %0d writes",
             phase, q, visit_arrivals, visit_interval, visit_span, writes);
  end
  $display("visit at enqueue: %0d phases, %0d wrong", SlotCycles, wrong);
endtask

// a reset, then an arrival in every slot on class 0 of every output from the
// first slot in which a cell can be queued; every state write of those
// queues in the first lane follows the recurrence at its stamp
task automatic test_arrival_after_reset();
  localparam int Shift = 4;
  localparam int ArrivalSlots = 2 * LagSlots;
  slot_count_t arrival_slots[$];
  slot_count_t first_slot;
  int first_write[ReviewOutputs];
  int writes;
  int wrong;
  int open_cycle;
  int clear_cycle;
  int latest;

  cfg.active.rate_shift = 4'(Shift);
  cfg.active.length_ceiling = 5'd16;
  cfg.active.age_limit = 16'hFFFF;
  for (int q = 0; q < ReviewQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;

  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  #1 rst_n = 1'b1;
  open_cycle = 0;
  clear_cycle = -1;
  fork
    wait (arrivals_open);
    forever begin
      @(posedge clk);
      open_cycle++;
      #1 if (clear_cycle < 0 && !u_weight.g_lane[0].u_lane.clearing_q) clear_cycle = open_cycle;
    end
  join_any
  disable fork;

  first_slot = slot.slot_count;
  for (int output_index = 0; output_index < ReviewOutputs; output_index++) first_write[output_index] = -1;
  writes = 0;
  wrong = 0;
  for (int cycle = 0; cycle < (ArrivalSlots + LagSlots) * SlotCycles; cycle++) begin
    if (int'(slot.phase) == PhEnqueue && cycle < ArrivalSlots * SlotCycles) begin
      arrival.valid = 1'b1;
      arrival.dropped = 1'b0;
      arrival.cls = '0;
      arrival.bitmap = '1;
      arrival_slots.push_back(slot.slot_count);
    end

    if (u_weight.g_lane[0].u_lane.write_enable && !u_weight.g_lane[0].u_lane.clearing_q
        && int'(u_weight.g_lane[0].u_lane.write_entry) % NumClasses == 0) begin
      int output_index;
      real expected;
      real written;
      output_index = int'(u_weight.g_lane[0].u_lane.write_entry) / NumClasses;
      expected = listed_rate(u_weight.g_lane[0].u_lane.write_data.stamp, arrival_slots, Shift);
      written = written_rate();
      if (first_write[output_index] < 0 && written > 0.0) begin
        first_write[output_index] = int'(slot_count_t'(slot.slot_count - first_slot));
      end
      writes++;
      if (!rate_close(written, expected)) wrong++;
      check(rate_close(written, expected), $sformatf(
            "arrival after reset: queue %0d wrote rate %f at stamp %0d, recurrence %f",
            output_index * NumClasses, written, u_weight.g_lane[0].u_lane.write_data.stamp, expected));
    end

    @(posedge clk);
    #1 arrival.valid = 1'b0;
  end

  latest = 0;
  for (int output_index = 0; output_index < ReviewOutputs; output_index++) begin
    check(first_write[output_index] >= 0 && first_write[output_index] <= LagSlots, $sformatf(
          "arrival after reset: queue %0d first written with a rate %0d slots after the first arrival, bound %0d",
          output_index * NumClasses, first_write[output_index], LagSlots));
    if (first_write[output_index] > latest) latest = first_write[output_index];
  end
  for (int q = 0; q < ReviewQueues; q++) weight.class_len[q/NumClasses][q%NumClasses] = '0;
  $display("arrival after reset: state memory cleared %0d cycles after reset (-1 for later), first arrival %0d cycles after reset, %0d state writes, %0d off the recurrence, latest first write %0d slots after it",
           clear_cycle, open_cycle, writes, wrong, latest);
endtask
