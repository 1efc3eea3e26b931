module mv_weight_lane
  import mv_pkg::*;
#(
    parameter int Outputs = 8
) (
    input logic clk,
    input logic rst_n,
    input phase_t phase,
    input slot_count_t slot_count,
    input logic [RateShiftWidth-1:0] rate_shift,
    input logic [CeilingWidth-1:0] length_ceiling,
    input logic [RateWidth-1:0] rate_floor,
    input logic [AgeWidth-1:0] age_limit,
    input tier_t [NumClasses-1:0] class_tier,

    input logic arrival_valid,
    input logic arrival_dropped,
    input class_t arrival_class,
    input logic [Outputs-1:0] arrival_bitmap,
    input logic [Outputs-1:0][NumClasses-1:0] head_change,
    input len_t class_len[Outputs][NumClasses],

    output key_t class_key[Outputs][NumClasses]
);

  localparam int Entries = Outputs * NumClasses;
  localparam int EntryWidth = $clog2(Entries);
  localparam int CountWidth = 6;
  localparam int StampWidth = 6;
  localparam int IntervalWidth = 7;
  localparam int DecayWidth = 25;
  localparam int DecayFrac = DecayWidth - 1;
  localparam int BacklogFrac = 8;
  localparam int BacklogWidth = 16 + BacklogFrac;
  localparam int RateFrac = RateWidth;
  localparam int StoredRateWidth = RateWidth + 8;
  localparam int StoredRateFrac = StoredRateWidth;
  localparam int WideRateWidth = DecayFrac + 1;
  localparam int CapWidth = LenWidth + BacklogFrac;
  localparam int ShiftedWidth = RateWidth + (1 << CeilingWidth) - 1;
  localparam int NumeratorWidth = ((CapWidth > BacklogWidth) ? CapWidth : BacklogWidth) + 1;
  localparam int LogTableFrac = 14;
  localparam int LogSumWidth = LogIntWidth + LogTableFrac + 2;
  localparam int RefreshPhase = 0;
  localparam int ServedPhase = RefreshPhase + 1;
  localparam int WriteStage = 7;
  localparam int NumeratorStage = 11;
  localparam int KeyStage = 13;
  localparam int Stages = KeyStage + 1;
  localparam int OutputIndexWidth = EntryWidth - ClassWidth;
  localparam logic [LogWidth-1:0] LogMax = '1;

  typedef logic [EntryWidth-1:0] entry_index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [IntervalWidth-1:0] interval_t;
  typedef logic [DecayWidth-1:0] decay_t;
  typedef logic [BacklogWidth-1:0] backlog_t;
  typedef logic [WideRateWidth-1:0] wide_rate_t;
  typedef logic [StoredRateWidth-1:0] stored_rate_t;
  typedef logic [CapWidth-1:0] cap_t;
  typedef logic [NumeratorWidth-1:0] numerator_t;
  typedef logic [LogIntWidth+LogTableFrac-1:0] log_fine_t;
  typedef logic [LogTableFrac-1:0] log_step_t;

  typedef struct packed {
    stored_rate_t rate;
    slot_count_t stamp;
    backlog_t backlog;
    slot_count_t head_since;
    logic aged;
    logic late;
  } entry_t;

  // state memory clear after reset
  logic clearing_q;
  entry_index_t clear_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing_q <= 1'b1;
      clear_index_q <= '0;
    end else if (clearing_q) begin
      clear_index_q <= clear_index_q + entry_index_t'(1);
      if (clear_index_q == entry_index_t'(Entries - 1)) clearing_q <= 1'b0;
    end
  end

  // arrival, drop and head events
  logic [Entries-1:0] arrival_hit;
  logic [Entries-1:0] drop_hit;
  logic [Entries-1:0] head_hit;

  always_comb begin
    for (int output_index = 0; output_index < Outputs; output_index++) begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        arrival_hit[output_index*NumClasses+class_index] = arrival_valid
            && arrival_bitmap[output_index] && (arrival_class == class_t'(class_index));
        drop_hit[output_index*NumClasses+class_index] = arrival_hit[output_index*NumClasses+class_index]
            && arrival_dropped;
        head_hit[output_index*NumClasses+class_index] = head_change[output_index][class_index];
      end
    end
  end

  // effective slot, the last slot whose arrivals are all counted
  slot_count_t effective_slot;

  assign effective_slot = (phase >= phase_t'(PhEnqueue)) ? slot_count : slot_count - slot_count_t'(1);

  // visit selection, dirty queues first, one refresh per slot
  logic [Stages-1:0] stage_valid_q;
  entry_index_t stage_entry_q[Stages];
  count_t arrival_count_q[Entries];
  count_t drop_count_q[Entries];
  logic [Entries-1:0] head_pending_q;
  stamp_t head_stamp_q[Entries];
  logic [Entries-1:0] dirty;
  logic [Entries-1:0] in_flight;
  logic [Entries-1:0] candidates;
  logic [Entries-1:0] served_candidates;
  entry_index_t scan_q;
  entry_index_t refresh_q;
  logic [Entries-1:0] refresh_select_q;
  logic dirty_found;
  entry_index_t dirty_entry;
  logic served_found;
  entry_index_t served_entry;
  logic refresh_slot;
  logic served_slot;
  logic visit;
  entry_index_t visit_entry;

  // the in-flight mask is registered because the stages shift every cycle,
  // so the next mask is the visit and the stages ahead of the write
  logic [Entries-1:0] in_flight_next;
  logic [Entries-1:0] in_flight_q;

  always_comb begin
    in_flight_next = '0;
    if (visit) in_flight_next[visit_entry] = 1'b1;
    for (int stage = 0; stage < WriteStage; stage++) begin
      if (stage_valid_q[stage]) in_flight_next[stage_entry_q[stage]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_next;
    end
  end

  assign in_flight = in_flight_q;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      dirty[entry] = (arrival_count_q[entry] != '0) || (drop_count_q[entry] != '0)
          || head_pending_q[entry];
    end
  end

  assign candidates = dirty & ~in_flight;

  // head changes waiting for phase 1, left once a visit samples the length after them
  logic [Entries-1:0] waiting_q;
  logic [Entries-1:0] wait_start;
  logic slot_end;
  stamp_t wait_q[Entries];
  logic [Entries-1:0] sampled;
  logic [Entries-1:0] next_waiting;
  stamp_t waited[Entries];
  stamp_t longest[2*Entries];
  logic [Entries-1:0] oldest_q;

  always_comb begin
    sampled = '0;
    if (stage_valid_q[WriteStage]) sampled[stage_entry_q[WriteStage]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if ((visit && (visit_entry == entry_index_t'(entry))) || sampled[entry]) begin
          waiting_q[entry] <= 1'b0;
        end else if (head_hit[entry]) begin
          waiting_q[entry] <= 1'b1;
        end
      end
    end
  end

  // wait in slots, counted at the slot's last phase so that no subtraction
  // of the slot count lies in front of the oldest-pick tree
  assign wait_start = head_hit & ~waiting_q;
  assign slot_end   = (phase == phase_t'(SlotCycles - 1));

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (wait_start[entry]) begin
        wait_q[entry] <= slot_end ? stamp_t'(1) : '0;
      end else if (slot_end) begin
        wait_q[entry] <= wait_q[entry] + stamp_t'(1);
      end
    end
  end

  // the phase 1 choice is formed in phase 0, where only the refresh visits,
  // so the queues left for phase 1 are known without the visit search
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      next_waiting[entry] = (waiting_q[entry] || head_hit[entry]) && !in_flight[entry]
          && (clearing_q || !refresh_select_q[entry]);
      waited[entry] = (next_waiting[entry] && waiting_q[entry]) ? wait_q[entry] : '0;
      longest[Entries+entry] = waited[entry];
    end
    longest[0] = '0;
    for (int node = Entries - 1; node >= 1; node--) begin
      longest[node] = (longest[2*node] > longest[2*node+1]) ? longest[2*node] : longest[2*node+1];
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      oldest_q[entry] <= next_waiting[entry] && (waited[entry] == longest[1]);
    end
  end

  assign served_candidates = oldest_q;

  // first candidate at or after the scan position, wrapping
  always_comb begin
    logic [2*Entries-1:0] doubled;
    logic [2*Entries-1:0] doubled_served;
    doubled = {candidates, candidates};
    doubled_served = {served_candidates, served_candidates};
    dirty_found = |candidates;
    served_found = |served_candidates;
    dirty_entry = '0;
    served_entry = '0;
    for (int position = 2 * Entries - 1; position >= 0; position--) begin
      if (doubled[position] && (position >= int'(scan_q))) begin
        dirty_entry = entry_index_t'(position % Entries);
      end
      if (doubled_served[position] && (position >= int'(scan_q))) begin
        served_entry = entry_index_t'(position % Entries);
      end
    end
  end

  assign refresh_slot = (phase == phase_t'(RefreshPhase));
  assign served_slot  = (phase == phase_t'(ServedPhase));

  // the oldest head change takes phase 1 without moving the scan position,
  // so a served key follows its dequeue and the scan still reaches every queue
  always_comb begin
    if (clearing_q) begin
      visit = 1'b0;
      visit_entry = clear_index_q;
    end else if (refresh_slot) begin
      visit = !in_flight[refresh_q];
      visit_entry = refresh_q;
    end else if (served_slot && served_found) begin
      visit = 1'b1;
      visit_entry = served_entry;
    end else begin
      visit = dirty_found;
      visit_entry = dirty_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_q <= '0;
      refresh_q <= '0;
    end else if (!clearing_q) begin
      if (refresh_slot) refresh_q <= refresh_q + entry_index_t'(1);
      if (!refresh_slot && !(served_slot && served_found) && dirty_found) begin
        scan_q <= dirty_entry + entry_index_t'(1);
      end
    end
  end

  // refresh position decoded one cycle ahead, off the phase 1 choice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_select_q <= Entries'(1);
    end else if (!clearing_q && refresh_slot) begin
      refresh_select_q <= '0;
      refresh_select_q[refresh_q+entry_index_t'(1)] <= 1'b1;
    end
  end

  // pending event counts, emptied by a visit
  function automatic count_t count_up(input count_t count, input logic hit);
    if (hit && (count != '1)) return count + count_t'(1);
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < Entries; entry++) begin
        arrival_count_q[entry] <= '0;
        drop_count_q[entry] <= '0;
      end
      head_pending_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (visit && (visit_entry == entry_index_t'(entry))) begin
          arrival_count_q[entry] <= '0;
          drop_count_q[entry] <= '0;
          head_pending_q[entry] <= 1'b0;
        end else begin
          arrival_count_q[entry] <= count_up(arrival_count_q[entry], arrival_hit[entry]);
          drop_count_q[entry] <= count_up(drop_count_q[entry], drop_hit[entry]);
          if (head_hit[entry]) head_pending_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (head_hit[entry]) head_stamp_q[entry] <= slot_count[StampWidth-1:0];
    end
  end

  // pipeline occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], visit};
    end
  end

  always_ff @(posedge clk) begin
    stage_entry_q[0] <= visit_entry;
    for (int stage = 1; stage < Stages; stage++) stage_entry_q[stage] <= stage_entry_q[stage-1];
  end

  // capture of the visited queue
  count_t arrivals_1_q;
  count_t drops_1_q;
  logic head_1_q;
  stamp_t head_age_1_q;
  slot_count_t effective_1_q;
  slot_count_t now_1_q;

  always_ff @(posedge clk) begin
    arrivals_1_q <= count_up(arrival_count_q[visit_entry], arrival_hit[visit_entry]);
    drops_1_q <= count_up(drop_count_q[visit_entry], drop_hit[visit_entry]);
    head_1_q <= head_pending_q[visit_entry] || head_hit[visit_entry];
    head_age_1_q <= head_hit[visit_entry] ? '0 : slot_count[StampWidth-1:0] - head_stamp_q[visit_entry];
    effective_1_q <= effective_slot;
    now_1_q <= slot_count;
  end

  // state memory
  logic write_enable;
  entry_index_t write_entry;
  entry_t write_data;
  entry_t write_stage_q;
  entry_t read_data;

  always_comb begin
    if (clearing_q) begin
      write_enable = 1'b1;
      write_entry = clear_index_q;
      write_data = '{
          rate: '0,
          stamp: effective_slot,
          backlog: '0,
          head_since: slot_count,
          aged: 1'b0,
          late: 1'b0
      };
    end else begin
      write_enable = stage_valid_q[WriteStage];
      write_entry  = stage_entry_q[WriteStage];
      write_data   = write_stage_q;
    end
  end

  mv_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(entry_t))
  ) u_state (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr(write_entry),
      .wr_data(write_data),
      .rd_en  (visit),
      .rd_addr(visit_entry),
      .rd_data(read_data)
  );

  // interval since the last visit and head wait
  slot_count_t interval_full;
  interval_t interval;
  slot_count_t head_since;
  slot_count_t head_wait;
  logic aged;

  assign interval_full = effective_1_q - read_data.stamp;
  assign interval = (interval_full > slot_count_t'({IntervalWidth{1'b1}})) ? '1
                                                                          : interval_t'(interval_full);
  assign head_since = head_1_q ? now_1_q - slot_count_t'(head_age_1_q) : read_data.head_since;
  assign head_wait = now_1_q - head_since;

  // a wait that wrapped past 2^16 slots is still over the limit
  assign aged = (!head_1_q && (read_data.aged || (read_data.late && !head_wait[AgeWidth-1])))
      || (head_wait > age_limit);

  // slot of the first pending arrival, so a visit dates a single arrival
  // exactly and spreads several over the slots since the first
  stamp_t arrival_stamp_q[Entries];
  stamp_t arrival_age_1_q;
  slot_count_t span_full;
  interval_t span;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (arrival_hit[entry] && (arrival_count_q[entry] == '0)) begin
        arrival_stamp_q[entry] <= slot_count[StampWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    arrival_age_1_q <= (arrival_count_q[visit_entry] == '0) ? '0
        : slot_count[StampWidth-1:0] - arrival_stamp_q[visit_entry];
  end

  assign span_full = effective_1_q - (now_1_q - slot_count_t'(arrival_age_1_q)) + slot_count_t'(1);
  assign span = (span_full > slot_count_t'({IntervalWidth{1'b1}})) ? '1 : interval_t'(span_full);

  count_t arrivals_2_q;
  count_t drops_2_q;
  interval_t interval_2_q;
  interval_t span_2_q;
  logic single_2_q;
  entry_t entry_2_q;

  always_ff @(posedge clk) begin
    arrivals_2_q <= arrivals_1_q;
    drops_2_q <= drops_1_q;
    interval_2_q <= interval;
    span_2_q <= span;
    single_2_q <= (arrivals_1_q == count_t'(1));
    entry_2_q <= '{
        rate: read_data.rate,
        stamp: effective_1_q,
        backlog: read_data.backlog,
        head_since: head_since,
        aged: aged,
        late: head_wait[AgeWidth-1]
    };
  end

  // decay over the interval and share of the arrival span, four cycles
  localparam int DecayStages = 4;

  logic [RateShiftWidth-1:0] rate_shift_q[DecayStages+1];
  decay_t decay;
  decay_t share;

  mv_weight_decay #(
      .IntervalWidth(IntervalWidth),
      .DecayWidth   (DecayWidth)
  ) u_decay (
      .clk       (clk),
      .interval  (interval_2_q),
      .span      (span_2_q),
      .single    (single_2_q),
      .rate_shift(rate_shift),
      .decay     (decay),
      .share     (share)
  );

  count_t arrivals_q[DecayStages];
  count_t drops_q[DecayStages];
  entry_t entry_q[DecayStages];

  always_ff @(posedge clk) begin
    arrivals_q[0] <= arrivals_2_q;
    drops_q[0] <= drops_2_q;
    entry_q[0] <= entry_2_q;
    for (int stage = 1; stage < DecayStages; stage++) begin
      arrivals_q[stage] <= arrivals_q[stage-1];
      drops_q[stage] <= drops_q[stage-1];
      entry_q[stage] <= entry_q[stage-1];
    end
  end

  // the decay samples the shift one cycle ahead of the interval, and the
  // drop scale must use the same sample
  always_ff @(posedge clk) begin
    rate_shift_q[0] <= rate_shift;
    for (int stage = 1; stage <= DecayStages; stage++) rate_shift_q[stage] <= rate_shift_q[stage-1];
  end

  // decayed state and folded arrivals
  localparam int ProductWidth = DecayWidth + BacklogWidth;
  localparam int AddWidth = DecayWidth + CountWidth;
  localparam int DropShiftWidth = AddWidth + (1 << RateShiftWidth);

  logic [ProductWidth-1:0] rate_product;
  logic [ProductWidth-1:0] backlog_product;
  wide_rate_t rate_decayed_q;
  backlog_t backlog_decayed_q;
  logic [AddWidth-1:0] arrival_part_q;
  logic [AddWidth-1:0] drop_part_q;
  logic [RateShiftWidth-1:0] rate_shift_decay_q;
  entry_t entry_decay_q;

  assign rate_product = (ProductWidth'(entry_q[DecayStages-1].rate) << (DecayFrac - StoredRateFrac))
      * ProductWidth'(decay);
  assign backlog_product = ProductWidth'(entry_q[DecayStages-1].backlog) * ProductWidth'(decay);

  always_ff @(posedge clk) begin
    rate_decayed_q <= wide_rate_t'(rate_product >> DecayFrac);
    backlog_decayed_q <= backlog_t'(backlog_product >> DecayFrac);
    arrival_part_q <= AddWidth'(arrivals_q[DecayStages-1]) * AddWidth'(share);
    drop_part_q <= AddWidth'(drops_q[DecayStages-1]) * AddWidth'(share);
    rate_shift_decay_q <= rate_shift_q[DecayStages];
    entry_decay_q <= entry_q[DecayStages-1];
  end

  // new rate and backlog, saturated
  logic [AddWidth:0] rate_sum;
  logic [StoredRateWidth:0] rate_stored;
  logic [AddWidth:0] rate_sum_rounded;
  logic [RateWidth:0] rate_rounded;
  logic [DropShiftWidth-1:0] drop_scaled;
  logic [DropShiftWidth:0] backlog_sum;
  entry_t entry_next;

  assign rate_sum = (AddWidth + 1)'(rate_decayed_q) + (AddWidth + 1)'(arrival_part_q);
  assign rate_stored = (StoredRateWidth + 1)'(rate_sum >> (DecayFrac - StoredRateFrac));

  // the key takes the rate rounded to 16 bits, formed from the same terms in
  // parallel so the denominator cycle gains no carry chain
  assign rate_sum_rounded = (AddWidth + 1)'(rate_decayed_q) + (AddWidth + 1)'(arrival_part_q)
      + (AddWidth + 1)'(1 << (DecayFrac - RateFrac - 1));
  assign rate_rounded = (RateWidth + 1)'(rate_sum_rounded >> (DecayFrac - RateFrac));
  assign drop_scaled = (DropShiftWidth'(drop_part_q) << rate_shift_decay_q) >> (DecayFrac - BacklogFrac);
  assign backlog_sum = (DropShiftWidth + 1)'(backlog_decayed_q) + (DropShiftWidth + 1)'(drop_scaled);

  always_comb begin
    entry_next = entry_decay_q;
    entry_next.rate = rate_stored[StoredRateWidth] ? '1 : rate_stored[StoredRateWidth-1:0];
    entry_next.backlog = (backlog_sum > (DropShiftWidth + 1)'({BacklogWidth{1'b1}})) ? '1
                                                                                   : backlog_t'(backlog_sum);
  end

  logic [RateWidth-1:0] key_rate_q;

  always_ff @(posedge clk) begin
    write_stage_q <= entry_next;
    key_rate_q <= rate_rounded[RateWidth] ? '1 : rate_rounded[RateWidth-1:0];
  end

  // denominator, class length and backlog of the key
  logic [OutputIndexWidth-1:0] key_output;
  class_t key_class;
  logic [RateWidth-1:0] denominator;
  logic [RateWidth-1:0] denominator_q;
  len_t length_q;
  backlog_t backlog_q[3];
  logic aged_q[KeyStage-WriteStage];
  tier_t tier_q[KeyStage-WriteStage];

  assign key_output = stage_entry_q[WriteStage][EntryWidth-1:ClassWidth];
  assign key_class  = stage_entry_q[WriteStage][ClassWidth-1:0];

  always_comb begin
    denominator = key_rate_q;
    if (denominator < rate_floor) denominator = rate_floor;
    if (denominator == '0) denominator = RateWidth'(1);
  end

  // an empty queue keeps its wait running but has no head cell to lift
  always_ff @(posedge clk) begin
    denominator_q <= denominator;
    length_q <= class_len[key_output][key_class];
    backlog_q[0] <= write_stage_q.backlog;
    aged_q[0] <= write_stage_q.aged && (class_len[key_output][key_class] != '0);
    tier_q[0] <= class_tier[key_class];
    for (int stage = 1; stage < KeyStage - WriteStage; stage++) begin
      aged_q[stage] <= aged_q[stage-1];
      tier_q[stage] <= tier_q[stage-1];
    end
  end

  // length ceiling, the cells of 2^w slots at the denominator rate
  logic [ShiftedWidth-1:0] shifted;
  cap_t ceiling_q;
  len_t length_1_q;

  assign shifted = (ShiftedWidth'(denominator_q) << length_ceiling) >> (RateFrac - BacklogFrac);

  always_ff @(posedge clk) begin
    ceiling_q <= (shifted[ShiftedWidth-1:CapWidth] != '0) ? '1 : cap_t'(shifted);
    length_1_q <= length_q;
    backlog_q[1] <= backlog_q[0];
  end

  // capped length
  cap_t length_scaled;
  cap_t capped_q;

  assign length_scaled = {length_1_q, BacklogFrac'(0)};

  always_ff @(posedge clk) begin
    capped_q <= (length_scaled < ceiling_q) ? length_scaled : ceiling_q;
    backlog_q[2] <= backlog_q[1];
  end

  // numerator, the capped length plus the backlog in 2^-8 cells
  numerator_t numerator_q;
  logic numerator_zero_q[2];

  always_ff @(posedge clk) begin
    numerator_q <= numerator_t'(capped_q) + numerator_t'(backlog_q[2]);
  end

  always_ff @(posedge clk) begin
    numerator_zero_q[0] <= (numerator_q == '0);
    numerator_zero_q[1] <= numerator_zero_q[0];
  end

  // each logarithm takes two cycles, normalization then table
  log_fine_t denominator_coarse;
  log_step_t denominator_step;
  log_fine_t numerator_coarse;
  log_step_t numerator_step;

  mv_weight_log #(
      .Width    (RateWidth),
      .TableFrac(LogTableFrac)
  ) u_denominator_log (
      .clk   (clk),
      .value (denominator_q),
      .coarse(denominator_coarse),
      .step  (denominator_step)
  );

  mv_weight_log #(
      .Width    (NumeratorWidth),
      .TableFrac(LogTableFrac)
  ) u_numerator_log (
      .clk   (clk),
      .value (numerator_q),
      .coarse(numerator_coarse),
      .step  (numerator_step)
  );

  // numerator scale less the denominator logarithm, held for the numerator
  localparam logic [LogSumWidth-1:0] NumeratorScale = LogSumWidth'((RateFrac - BacklogFrac) << LogTableFrac);

  logic [LogSumWidth-1:0] offset_q[KeyStage-NumeratorStage+1];

  always_ff @(posedge clk) begin
    offset_q[0] <= NumeratorScale - LogSumWidth'(denominator_coarse) - LogSumWidth'(denominator_step);
    for (int stage = 1; stage <= KeyStage - NumeratorStage; stage++) begin
      offset_q[stage] <= offset_q[stage-1];
    end
  end

  // key, log2(numerator * 2^8 / denominator) saturating at both ends
  logic [LogSumWidth-1:0] log_sum;
  logic [LogWidth-1:0] key_log;
  logic aged_key;
  tier_t tier_key;
  key_t key_q[Entries];

  assign aged_key = aged_q[KeyStage-WriteStage-1];
  assign tier_key = tier_q[KeyStage-WriteStage-1];

  assign log_sum = LogSumWidth'(numerator_coarse) + LogSumWidth'(numerator_step)
      + offset_q[KeyStage-NumeratorStage];

  always_comb begin
    if (numerator_zero_q[1] || log_sum[LogSumWidth-1]) begin
      key_log = '0;
    end else if (log_sum[LogSumWidth-2:LogTableFrac-LogFracWidth+LogWidth] != '0) begin
      key_log = LogMax;
    end else begin
      key_log = log_sum[LogTableFrac-LogFracWidth+:LogWidth];
    end
  end

  // head changes that reach a visit after its capture
  logic [Stages-1:0] head_moved_q;

  always_ff @(posedge clk) begin
    head_moved_q[0] <= 1'b0;
    for (int stage = 1; stage < Stages; stage++) begin
      head_moved_q[stage] <= head_moved_q[stage-1] || head_hit[stage_entry_q[stage-1]];
    end
  end

  // a head change clears the override at once, and a visit captured before
  // it cannot set the override again, so an aged key never outlives its head
  logic key_aged;

  assign key_aged = aged_key && !head_moved_q[KeyStage] && !head_hit[stage_entry_q[KeyStage]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < Entries; entry++) key_q[entry] <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (head_hit[entry]) key_q[entry][KeyWidth-1] <= 1'b0;
      end
      if (stage_valid_q[KeyStage]) key_q[stage_entry_q[KeyStage]] <= {key_aged, tier_key, key_log};
    end
  end

  always_comb begin
    for (int output_index = 0; output_index < Outputs; output_index++) begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        class_key[output_index][class_index] = key_q[output_index*NumClasses+class_index];
      end
    end
  end

endmodule
