module mv_weight_lag_checker
  import mv_pkg::*;
#(
    parameter int Entries = 64,
    parameter int EntryWidth = 6,
    parameter int CountWidth = 6
) (
    input logic clk,
    input logic rst_n,
    input phase_t phase,
    input slot_count_t slot_count,
    input logic clearing,
    input logic [Entries-1:0] dirty,
    input logic [Entries-1:0] in_flight,
    input logic visit,
    input logic [EntryWidth-1:0] visit_entry,
    input logic [EntryWidth-1:0] scan,
    input logic [Entries-1:0] arrival_hit,
    input logic [CountWidth-1:0] arrival_count[Entries]
);

  localparam int StateWriteCycles = 8;
  localparam int RotationPhase = 2;
  localparam int RotationCycles = SlotCycles - RotationPhase;

  // A visit made before an arrival is in flight up to seven cycles after it,
  // so the queue is a candidate for the rotation from this cycle of the
  // arrival's slot on.
  localparam int FreeCycle = PhEnqueue + StateWriteCycles;
  localparam int FreeSlot = FreeCycle / SlotCycles;
  localparam int FreePhase = FreeCycle % SlotCycles;
  localparam int FreeRotations = FreeSlot * RotationCycles
      + ((FreePhase > RotationPhase) ? FreePhase - RotationPhase : 0);
  localparam int VisitSlots = (Entries - 1 + FreeRotations) / RotationCycles;

  // arrivals come from the replicator in PhEnqueue only
  logic arrival_in_phase;

  assign arrival_in_phase = (arrival_hit == '0) || (phase == phase_t'(PhEnqueue));

  assert property (@(posedge clk) disable iff (!rst_n) arrival_in_phase)
  else $error("arrival outside PhEnqueue");

`ifdef FORMAL
  // One queue stands for every queue. The register is never written, so the
  // solver picks its value and it holds for the whole trace.
  logic [EntryWidth-1:0] watched;

  always_ff @(posedge clk) watched <= watched;
  localparam int Watched = 1;
`else
  localparam int Watched = Entries;
`endif

  for (genvar index = 0; index < Watched; index++) begin : g_watch
`ifdef FORMAL
    wire [EntryWidth-1:0] entry = watched;
`else
    wire [EntryWidth-1:0] entry = EntryWidth'(index);
`endif

    // slot of the oldest arrival not yet taken by a visit, for arrivals after the clear
    logic tracked_q;
    slot_count_t since_q;
    logic visited;
    logic open;

    assign visited = visit && (visit_entry == entry);
    assign open = arrival_count[entry] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tracked_q <= 1'b0;
      end else if (visited) begin
        tracked_q <= 1'b0;
      end else if (!open && arrival_hit[entry]) begin
        tracked_q <= !clearing;
      end
      if (!visited && !open && arrival_hit[entry]) since_q <= slot_count;
    end

    // rotation cycles since the queue became a candidate, and its distance from the scan
    slot_count_t age;
    logic past_free;
    logic [31:0] rotations;
    logic [EntryWidth-1:0] distance;

    assign age = slot_count - since_q;
    assign past_free = (age > slot_count_t'(FreeSlot))
        || ((age == slot_count_t'(FreeSlot)) && (phase >= phase_t'(FreePhase)));
    assign rotations = 32'(age - slot_count_t'(FreeSlot)) * RotationCycles
        + ((phase > phase_t'(RotationPhase)) ? 32'(phase) - RotationPhase : 0)
        - ((FreePhase > RotationPhase) ? FreePhase - RotationPhase : 0);
    assign distance = entry - scan;

    logic tracked_open;
    logic rotation_ahead;
    logic visit_due;

    assign tracked_open = !tracked_q || (open && !clearing);
    assign rotation_ahead = !(tracked_q && past_free) || (!in_flight[entry] && dirty[entry]
        && (32'(distance) + rotations <= 32'(Entries - 1)));
    assign visit_due = !tracked_q || (age <= slot_count_t'(VisitSlots));

    assert property (@(posedge clk) disable iff (!rst_n) tracked_open)
    else $error("queue %0d tracked without a pending arrival or in the clear", entry);

    // Every rotation cycle visits a candidate between the scan and this queue,
    // so the distance falls by at least one in each, and the rotation reaches
    // the queue within one pass.
    assert property (@(posedge clk) disable iff (!rst_n) rotation_ahead)
    else
      $error(
          "queue %0d at distance %0d from the scan after %0d rotation cycles",
          entry,
          distance,
          rotations
      );

    assert property (@(posedge clk) disable iff (!rst_n) visit_due)
    else
      $error(
          "queue %0d waited %0d slots for a visit after an arrival, bound %0d",
          entry,
          age,
          VisitSlots
      );
  end

endmodule

bind mv_weight_lane mv_weight_lag_checker #(
    .Entries   (Entries),
    .EntryWidth(EntryWidth),
    .CountWidth(CountWidth)
) u_weight_lag_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .phase        (phase),
    .slot_count   (slot_count),
    .clearing     (clearing_q),
    .dirty        (dirty),
    .in_flight    (in_flight),
    .visit        (visit),
    .visit_entry  (visit_entry),
    .scan         (scan_q),
    .arrival_hit  (arrival_hit),
    .arrival_count(arrival_count_q)
);
