module mv_weight_checker
  import mv_pkg::*;
#(
    parameter int Entries = 64,
    parameter int EntryWidth = 6,
    parameter int CountWidth = 6,
    parameter int StampWidth = 6,
    parameter int Stages = 14,
    parameter int WriteStage = 7
) (
    input logic clk,
    input logic rst_n,
    input slot_count_t slot_count,
    input logic clearing,
    input logic [Entries-1:0] dirty,
    input logic visit,
    input logic [EntryWidth-1:0] visit_entry,
    input logic [CountWidth-1:0] arrival_count[Entries],
    input logic [CountWidth-1:0] drop_count[Entries],
    input logic [Entries-1:0] in_flight,
    input logic [Stages-1:0] stage_valid,
    input logic [EntryWidth-1:0] stage_entry[Stages],
    input logic [EntryWidth-1:0] refresh,
    input logic [Entries-1:0] refresh_select,
    input logic visit_read,
    input slot_count_t interval_full,
    input logic [CountWidth-1:0] arrivals,
    input slot_count_t span_full,
    input logic served_phase,
    input logic [Entries-1:0] waiting,
    input logic [Entries-1:0] wait_start,
    input logic [StampWidth-1:0] wait_slots[Entries],
    input logic key_stage_valid,
    input logic [RateWidth-1:0] rate,
    input logic [RateWidth-1:0] rate_floor
);

  localparam int ScanSlots = (Entries + SlotCycles - 3) / (SlotCycles - 2) + 1;

  // event counts never reach saturation
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n) arrival_count[entry] != '1)
    else $error("arrival count of entry %0d saturated", entry);

    assert property (@(posedge clk) disable iff (!rst_n) drop_count[entry] != '1)
    else $error("drop count of entry %0d saturated", entry);
  end

  // a queue with no measured rate takes the floor as its key denominator
  c_zero_rate_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
      key_stage_valid && rate == '0 && rate_floor != '0);

  // registered in-flight mask and refresh selection against the stages and position
  logic [Entries-1:0] stages_open;
  logic [Entries-1:0] refresh_decoded;

  always_comb begin
    stages_open = '0;
    for (int stage = 0; stage <= WriteStage; stage++) begin
      if (stage_valid[stage]) stages_open[stage_entry[stage]] = 1'b1;
    end
    refresh_decoded = '0;
    refresh_decoded[refresh] = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_flight == stages_open)
  else $error("in-flight mask %h off the stages %h", in_flight, stages_open);

  assert property (@(posedge clk) disable iff (!rst_n) refresh_select == refresh_decoded)
  else $error("refresh selection %h off the refresh position %0d", refresh_select, refresh);

  // a visit never reads a queue whose update is still in flight
  assert property (@(posedge clk) disable iff (!rst_n) visit |-> !in_flight[visit_entry])
  else $error("visit of a queue in flight");

  // the refresh bounds the interval since the last visit
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      visit_read |-> interval_full <= slot_count_t'(Entries + 3))
  else $error("visit interval %0d beyond the refresh period", interval_full);

  // arrivals fall inside the interval they are folded over
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      visit_read && (arrivals != '0) |-> (span_full != '0) && (span_full <= interval_full))
  else $error("arrival span %0d outside the visit interval %0d", span_full, interval_full);

  // the wait counter matches the slot count since the head change
  logic [StampWidth-1:0] waiting_since[Entries];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (wait_start[entry]) waiting_since[entry] <= slot_count[StampWidth-1:0];
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_wait
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting[entry] |-> wait_slots[entry] == slot_count[StampWidth-1:0] - waiting_since[entry])
    else $error("wait count of entry %0d off the slot count", entry);
  end

  // phase 1 goes to the head change that has waited longest
  logic [Entries-1:0] served_open;
  logic [StampWidth-1:0] visit_waited;

  assign served_open  = waiting & ~in_flight;
  assign visit_waited = slot_count[StampWidth-1:0] - waiting_since[visit_entry];

  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      served_phase && (served_open != '0) |-> visit && served_open[visit_entry])
  else $error("phase 1 passed over a waiting head change");

  for (genvar entry = 0; entry < Entries; entry++) begin : g_served
    assert property (@(posedge clk) disable iff (!rst_n || clearing)
        served_phase && served_open[entry] |-> (slot_count[StampWidth-1:0] - waiting_since[entry]) <= visit_waited)
    else $error("phase 1 took a newer head change ahead of entry %0d", entry);
  end

  // a waiting head change is taken within the scan bound
  slot_count_t waiting_start_q[Entries];
  logic [Entries-1:0] waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (waiting[entry] && !waiting_q[entry]) waiting_start_q[entry] <= slot_count;
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_waiting
    assert property (@(posedge clk) disable iff (!rst_n || clearing)
        waiting_q[entry] |-> (slot_count - waiting_start_q[entry]) <= slot_count_t'(ScanSlots))
    else $error("head change of entry %0d waited beyond %0d slots", entry, ScanSlots);
  end

  // every dirty queue is visited within the scan bound
  slot_count_t dirty_since_q[Entries];
  logic [Entries-1:0] dirty_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else begin
      dirty_q <= dirty;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (dirty[entry] && !dirty_q[entry]) dirty_since_q[entry] <= slot_count;
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_lag
    assert property (@(posedge clk) disable iff (!rst_n || clearing)
        dirty_q[entry] |-> (slot_count - dirty_since_q[entry]) <= slot_count_t'(ScanSlots))
    else $error("queue %0d waited beyond %0d slots for a visit", entry, ScanSlots);
  end

endmodule

bind mv_weight_lane mv_weight_checker #(
    .Entries   (Entries),
    .EntryWidth(EntryWidth),
    .CountWidth(CountWidth),
    .StampWidth(StampWidth),
    .Stages    (Stages),
    .WriteStage(WriteStage)
) u_weight_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_count     (slot_count),
    .clearing       (clearing_q),
    .dirty          (dirty),
    .visit          (visit),
    .visit_entry    (visit_entry),
    .arrival_count  (arrival_count_q),
    .drop_count     (drop_count_q),
    .in_flight      (in_flight),
    .stage_valid    (stage_valid_q),
    .stage_entry    (stage_entry_q),
    .refresh        (refresh_q),
    .refresh_select (refresh_select_q),
    .visit_read     (stage_valid_q[0]),
    .interval_full  (interval_full),
    .arrivals       (arrivals_1_q),
    .span_full      (span_full),
    .served_phase   (served_slot),
    .waiting        (waiting_q),
    .wait_start     (wait_start),
    .wait_slots     (wait_q),
    .key_stage_valid(stage_valid_q[WriteStage]),
    .rate           (key_rate_q),
    .rate_floor     (rate_floor)
);
