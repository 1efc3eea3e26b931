module tb_weight;
  import mv_pkg::*;

  localparam int LaneQueues = ((NumPorts < 8) ? NumPorts : 8) * NumClasses;
  localparam int KeyCycles = 14;
  localparam int KeySlots = (KeyCycles + SlotCycles - 1) / SlotCycles;
  // an arrival's queue is a candidate for the rotation from cycle PhEnqueue + 8 of its slot
  localparam int FreeSlots = (PhEnqueue + 8) / SlotCycles;
  localparam int LagSlots = FreeSlots + (LaneQueues + SlotCycles - 3) / (SlotCycles - 2) - 1 + KeySlots;
  localparam int AgeLagSlots = LaneQueues + 1 + KeySlots;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = !clk;

  // slot timing
  mv_slot_if slot ();

  mv_slot_timer u_slot_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.timer)
  );

  // units under test
  mv_cfg_if cfg ();
  mv_arrival_if arrival ();
  mv_arrival_if replicated ();
  mv_weight_if weight ();
  mv_sched_if sched ();
  mv_group_lookup_if lookup ();
  mv_group_cfg_if group_cfg ();
  mv_enq_req_if enq_req ();
  mv_voq_enq_if voq_enq ();
  mv_refcnt_if refcnt ();
  mv_stats_if stats ();

  // no flush runs in this testbench, so the outputs in service are the enabled ones
  assign cfg.out_active = cfg.active.out_enable;

  mv_weight_gen #(
      .Index(0)
  ) u_weight (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot),
      .cfg    (cfg),
      .arrival(arrival),
      .weight (weight),
      .sched  (sched)
  );

  mv_replicator #(
      .Index(0)
  ) u_replicator (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot),
      .cfg    (cfg),
      .enq_req(enq_req),
      .voq_enq(voq_enq),
      .refcnt (refcnt),
      .arrival(replicated),
      .stats  (stats)
  );

  mv_group_table u_group_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .lookup   (lookup),
      .group_cfg(group_cfg)
  );

  // A cell starts no earlier than the cycle in which the group-table sweep
  // ends and is queued in the first slot that starts at least eight cycles
  // after its last beat, so no arrival reaches the lane before that slot.
  logic arrivals_open = 1'b0;
  int   early_arrivals = 0;

  initial
    forever begin
      arrivals_open = 1'b0;
      wait (rst_n);
      do begin
        @(posedge clk);
        #1;
      end while (!group_cfg.sweep_done && rst_n);
      repeat (SlotCycles + 7) @(posedge clk);
      #1;
      while (int'(slot.phase) != 0) begin
        @(posedge clk);
        #1;
      end
      while (int'(slot.phase) != PhEnqueue) begin
        @(posedge clk);
        #1;
      end
      if (rst_n) arrivals_open = 1'b1;
      wait (!rst_n);
    end

  always @(posedge clk) if (rst_n && arrival.valid && !arrivals_open) early_arrivals++;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("FAIL slot %0d: %s", slot.slot_count, what);
    end
  endtask

  task automatic to_phase(input int target);
    do begin
      @(posedge clk);
      #1;
    end while (slot.phase != phase_t'(target));
  endtask

  task automatic next_slot();
    to_phase(0);
  endtask

  // reference rate model, the per-slot recurrence in real arithmetic
  real model_rate[NumPorts][NumClasses];
  real model_backlog[NumPorts][NumClasses];

  // key of a queue with length l, backlog b and rate r in cells and cells per
  // slot, with the length capped at 2^w slots of the denominator rate; a lower
  // bound truncates the cap and the backlog to 2^-8 cells as the key does
  function automatic real model_log(input real length, input real backlog, input real rate,
                                    input bit lower);
    real floor_value;
    real ceiling;
    real numerator;
    real result;
    floor_value = real'(cfg.active.rate_floor) / 65536.0;
    if (rate < floor_value) rate = floor_value;
    if (rate < 1.0 / 65536.0) rate = 1.0 / 65536.0;
    ceiling = rate * $pow(2.0, real'(cfg.active.length_ceiling));
    if (lower) begin
      ceiling = $floor(ceiling * 256.0) / 256.0;
      if (backlog < 0.0) backlog = 0.0;
      backlog = $floor(backlog * 256.0) / 256.0;
    end
    numerator = ((length < ceiling) ? length : ceiling) + backlog;
    if (numerator < 1.0 / 256.0) return 0.0;
    result = $ln(numerator / rate) / $ln(2.0);
    if (result < 0.0) result = 0.0;
    if (result > 32767.0 / 1024.0) result = 32767.0 / 1024.0;
    return result;
  endfunction

  function automatic real key_log(input key_t key);
    return real'(key[LogWidth-1:0]) / 1024.0;
  endfunction

  `include "tb_weight_tests.svh"
  `include "tb_weight_review.svh"

  task automatic run_one(input string name);
    case (name)
      "group_table": test_group_table();
      "replicator": test_replicator();
      "broadcast": test_broadcast();
      "floor": test_floor();
      "ceiling": test_ceiling();
      "decay": test_decay();
      "bias": test_bias();
      "climb": test_climb();
      "age": test_age();
      "age_sweep": test_age_sweep();
      "age_clear": test_age_clear();
      "served_first": test_served_first();
      "scan_order": test_scan_order();
      "drop_behind_rotation": test_drop_behind_rotation();
      "visit_order": test_visit_order();
      "served_first_backlog": test_served_first_backlog();
      "rotation_passes_in_flight": test_rotation_passes_in_flight();
      "visit_at_enqueue": test_visit_at_enqueue();
      "arrival_after_reset": test_arrival_after_reset();
      default: check(1'b0, $sformatf("no case named %s", name));
    endcase
  endtask

  initial begin
    string only;
    cfg.active = '0;
    cfg.active.out_enable = '1;
    for (int c = 0; c < NumClasses; c++) cfg.active.class_tier[c] = tier_t'(c);
    cfg.active.rate_shift = 4'd4;
    cfg.active.length_ceiling = 5'd8;
    cfg.active.rate_floor = 16'h0040;
    cfg.active.age_limit = 16'd512;
    arrival.valid = 1'b0;
    arrival.dropped = 1'b0;
    arrival.cls = '0;
    arrival.bitmap = '0;
    weight.head_change = '0;
    for (int j = 0; j < NumPorts; j++) begin
      for (int c = 0; c < NumClasses; c++) weight.class_len[j][c] = '0;
    end
    lookup.req = '0;
    for (int i = 0; i < NumPorts; i++) lookup.group[i] = '0;
    group_cfg.wr_valid = 1'b0;
    group_cfg.wr_group = '0;
    group_cfg.wr_bitmap = '0;
    group_cfg.rd_req = 1'b0;
    group_cfg.rd_group = '0;
    enq_req.valid = 1'b0;
    enq_req.kind = EnqAdmit;
    enq_req.ptr = '0;
    enq_req.cls = '0;
    enq_req.bitmap = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // one case alone, from the first cycle in which a cell can arrive; with
    // +from_reset it starts at once, which breaks that rule on purpose
    if ($value$plusargs("only=%s", only)) begin
      if (only != "group_table" && !$test$plusargs("from_reset")) wait (arrivals_open);
      run_one(only);
    end else begin
      test_group_table();
      test_replicator();
      test_broadcast();
      test_floor();
      test_ceiling();
      test_decay();
      test_bias();
      test_climb();
      test_age();
      test_age_sweep();
      test_age_clear();
      test_served_first();
      test_scan_order();
      test_drop_behind_rotation();
      test_visit_order();
      test_served_first_backlog();
      test_rotation_passes_in_flight();
      test_visit_at_enqueue();
      test_arrival_after_reset();
    end

    check(early_arrivals == 0, $sformatf("%0d arrivals before a cell could be queued after reset",
                                         early_arrivals));
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "weight unit test failed");
    $display("PASS");
    $finish;
  end

endmodule
