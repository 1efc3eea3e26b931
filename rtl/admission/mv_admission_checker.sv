module mv_admission_checker
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic alloc_req,
    input logic rsp_valid,
    input logic rsp_ok,
    input ptr_t rsp_ptr,

    input logic init_valid,
    input ptr_t init_ptr,
    input logic dec_valid,
    input ptr_t dec_ptr,
    input logic release_valid,
    input ptr_t release_ptr,
    input logic flush_valid,
    input ptr_t flush_ptr,
    input logic discard_valid,
    input ptr_t discard_ptr,

    input logic answer_valid,
    input ptr_t pop_ptr,
    input logic zero_valid,
    input ptr_t zero_ptr,
    input logic push_valid,
    input ptr_t push_ptr,
    input len_t fresh_used,
    input len_t free_level,
    input len_t used,
    input len_t returning,

    input logic queue_overflow,
    input logic class_collision,
    input logic underflow,
    input logic flush_overflow,

    input logic fenced,
    input logic dbe,
    input mem_id_t dbe_mem,
    input mem_mask_t dbe_mask,

    input logic [NumClasses-1:0] lossless,
    input logic [NumClasses-1:0] xoff,
    input logic [NumClasses-1:0] limit_bits,

    input logic admit,
    input class_t req_class,
    input logic charge_headroom,
    input logic [NumClasses-1:0] below,
    input logic [NumClasses-1:0] room,
    input logic [NumClasses-1:0][AlphaWidth-1:0] alpha,
    input len_t head[NumClasses],
    input logic [NumClasses-1:0][LenWidth-1:0] headroom,
    input logic [NumClasses-1:0] drained,
    input logic signed [LenWidth+1:0] margin[NumClasses],
    input refcount_t init_count
);

  // free set, every pointer free after reset, taken at a pop and given back at a push
  logic [CellsPerInput-1:0] free_q;
  logic [CellsPerInput-1:0] freeing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
      freeing_q <= '0;
    end else begin
      if (answer_valid) free_q[pop_ptr] <= 1'b0;
      if (zero_valid) freeing_q[zero_ptr] <= 1'b1;
      if (release_valid) freeing_q[release_ptr] <= 1'b1;
      if (discard_valid) freeing_q[discard_ptr] <= 1'b1;
      if (push_valid) begin
        free_q[push_ptr] <= 1'b1;
        freeing_q[push_ptr] <= 1'b0;
      end
    end
  end

  // Discarded pointers of the last DiscardHold cycles. A discard can come
  // while the ingress still has beats of the cell to write, so its pointer
  // must reach the free list no sooner than SlotCycles + 2 cycles later.
  localparam int DiscardHold = SlotCycles + 1;

  logic [DiscardHold-1:0] discard_recent_q;
  ptr_t discard_recent_ptr_q[DiscardHold];
  logic push_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_recent_q <= '0;
    end else begin
      discard_recent_q <= {discard_recent_q[DiscardHold-2:0], discard_valid};
    end
  end

  always_ff @(posedge clk) begin
    discard_recent_ptr_q[0] <= discard_ptr;
    for (int age = 1; age < DiscardHold; age++) begin
      discard_recent_ptr_q[age] <= discard_recent_ptr_q[age-1];
    end
  end

  always_comb begin
    push_held = 1'b0;
    for (int age = 0; age < DiscardHold; age++) begin
      if (discard_recent_q[age] && discard_recent_ptr_q[age] == push_ptr) push_held = 1'b1;
    end
  end

  // xoff of the cycle before, and the lossless marks as the limit stages saw them
  logic [NumClasses-1:0] xoff_last_q;
  logic [NumClasses-1:0] lossless_1_q;
  logic [NumClasses-1:0] lossless_2_q;
  logic [NumClasses-1:0] lossless_3_q;
  logic [NumClasses-1:0] lossless_4_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xoff_last_q  <= '0;
      lossless_1_q <= '0;
      lossless_2_q <= '0;
      lossless_3_q <= '0;
      lossless_4_q <= '0;
    end else begin
      xoff_last_q  <= xoff;
      lossless_1_q <= lossless;
      lossless_2_q <= lossless_1_q;
      lossless_3_q <= lossless_2_q;
      lossless_4_q <= lossless_3_q;
    end
  end

  // immediate forms, also taken by the formal flow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_limit_is_xoff : assert ((lossless_4_q & (limit_bits ^ xoff_last_q)) == '0);
      a_limit_has_xoff : assert ((xoff_last_q & ~limit_bits) == '0);
      a_conservation :
      assert (fenced || 32'(used) + 32'(returning) + 32'(free_level) == 32'(fresh_used));
      a_free_list_range :
      assert (fresh_used <= len_t'(CellsPerInput) && free_level <= len_t'(CellsPerInput));
      a_free_queue_room : assert (!queue_overflow);
      a_class_port_free : assert (!class_collision);
      a_no_underflow : assert (!underflow);
      a_flush_hold_room : assert (!flush_overflow);
      a_one_count_op : assert (!(init_valid && dec_valid));
      a_fenced_after_dbe : assert (!dbe || fenced);
      a_dbe_mask_with_dbe : assert (dbe == (dbe_mask != '0));
      a_dbe_mem_first :
      assert (!dbe || dbe_mem == (dbe_mask[MemFreeList] ? MemFreeList :
          dbe_mask[MemRefCount] ? MemRefCount : MemNextPtr));
      a_no_push_when_fenced : assert (!(fenced && push_valid));
      a_ok_in_answer : assert (!rsp_ok || rsp_valid);
      a_no_double_free_now : assert (!push_valid || !free_q[push_ptr]);
      a_free_once_now :
      assert (!zero_valid || (!free_q[zero_ptr] && !freeing_q[zero_ptr]
          && !(release_valid && release_ptr == zero_ptr)
          && !(discard_valid && discard_ptr == zero_ptr)));
      a_discard_once_now :
      assert (!discard_valid || (!free_q[discard_ptr] && !freeing_q[discard_ptr]
          && !(release_valid && release_ptr == discard_ptr)));
      a_discard_push_margin : assert (!push_valid || !push_held);
      a_init_not_freed :
      assert (!init_valid || (!freeing_q[init_ptr] && !(discard_valid && discard_ptr == init_ptr)));
    end
  end

`ifndef SYNTHESIS

  default clocking @(posedge clk);
  endclocking

  logic [CellsPerInput-1:0] owned_q;

  // pointers handed out and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (rsp_valid && rsp_ok) owned_q[rsp_ptr] <= 1'b1;
      if (push_valid) owned_q[push_ptr] <= 1'b0;
    end
  end

  // allocation handshake
  a_alloc_spacing :
  assert property (disable iff (!rst_n) alloc_req |=> !alloc_req [* SlotCycles - 1]);

  a_alloc_answer :
  assert property (disable iff (!rst_n) alloc_req |-> ##AllocLatency rsp_valid);

  a_alloc_no_stray_answer :
  assert property (disable iff (!rst_n) rsp_valid |-> $past(alloc_req, AllocLatency));

  // pointer ownership
  a_no_double_grant :
  assert property (disable iff (!rst_n) rsp_valid && rsp_ok |-> !owned_q[rsp_ptr]);

  a_push_owned :
  assert property (disable iff (!rst_n) push_valid |-> owned_q[push_ptr]);

  a_init_owned :
  assert property (disable iff (!rst_n) init_valid |-> owned_q[init_ptr]);

  a_dec_owned :
  assert property (disable iff (!rst_n) dec_valid |-> owned_q[dec_ptr]);

  a_release_owned :
  assert property (disable iff (!rst_n) release_valid |-> owned_q[release_ptr]);

  a_discard_owned :
  assert property (disable iff (!rst_n) discard_valid |-> owned_q[discard_ptr]);

  a_flush_owned :
  assert property (disable iff (!rst_n) flush_valid |-> owned_q[flush_ptr]);

  a_pop_free :
  assert property (disable iff (!rst_n) answer_valid && !fenced |-> free_q[pop_ptr]);

  a_no_double_free :
  assert property (disable iff (!rst_n) push_valid |-> !free_q[push_ptr]);

  a_free_once :
  assert property (disable iff (!rst_n) zero_valid |-> !free_q[zero_ptr] && !freeing_q[zero_ptr]
      && !(release_valid && release_ptr == zero_ptr));

  a_release_once :
  assert property (disable iff (!rst_n) release_valid |-> !free_q[release_ptr]
      && !freeing_q[release_ptr]);

  a_push_freed :
  assert property (disable iff (!rst_n) push_valid |-> freeing_q[push_ptr]);

  // fence
  a_fence_sticky :
  assert property (disable iff (!rst_n) fenced |=> fenced);

  a_no_grant_when_fenced :
  assert property (disable iff (!rst_n) $past(fenced) && rsp_valid |-> !rsp_ok);

  // the active lossless marks take three cycles to reach xoff
  a_fenced_xoff :
  assert property (disable iff (!rst_n) rst_n [* 3] ##0 fenced |=> xoff == $past(lossless, 3));

  // served copies, for a flush that meets a partly served cell
  logic [CellsPerInput-1:0] served_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_q <= '0;
    end else begin
      if (init_valid) served_q[init_ptr] <= 1'b0;
      if (dec_valid) served_q[dec_ptr] <= 1'b1;
    end
  end

  c_flush_partly_served :
  cover property (disable iff (!rst_n) flush_valid && served_q[flush_ptr]);

  // cells admitted to the headroom while their class showed xoff, followed to their fanout
  logic late_1_q;
  logic late_2_q;
  logic [CellsPerInput-1:0] late_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_1_q <= 1'b0;
      late_2_q <= 1'b0;
      late_cell_q <= '0;
    end else begin
      late_1_q <= admit && charge_headroom && xoff[req_class];
      late_2_q <= late_1_q;
      if (init_valid) late_cell_q[init_ptr] <= 1'b0;
      if (rsp_valid && rsp_ok) late_cell_q[rsp_ptr] <= late_2_q;
    end
  end

  c_fanout8_at_limit_xoff :
  cover property (disable iff (!rst_n) init_valid && late_cell_q[init_ptr] && int'(init_count) == 8);

  // limits
  logic at_limit;

  assign at_limit = alloc_req && !fenced && !below[req_class] && !room[req_class];

  c_drop_at_limit :
  cover property (disable iff (!rst_n) at_limit && !lossless[req_class] && !admit);

  c_headroom_charge :
  cover property (disable iff (!rst_n) admit && charge_headroom);

  c_limit_alpha0 :
  cover property (disable iff (!rst_n) at_limit && alpha[req_class] == alpha_t'(0));

  c_limit_alpha15 :
  cover property (disable iff (!rst_n) at_limit && alpha[req_class] == alpha_t'(15));

  logic [NumClasses-1:0] headroom_full;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      headroom_full[c] = lossless[c] && headroom[c] != '0 && head[c] == headroom[c];
    end
  end

  c_headroom_full :
  cover property (disable iff (!rst_n) headroom_full != '0);

  // admission limit for the input-side mark
  a_limit_after_reset :
  assert property (!rst_n |=> limit_bits == '0);

  c_limit_lossy :
  cover property (disable iff (!rst_n) (limit_bits & ~lossless_4_q) != '0);

  c_limit_lossy_falls :
  cover property (disable iff (!rst_n) ($past(limit_bits) & ~limit_bits & ~lossless_4_q) != '0);

  // xoff edges, and a release by the half-reserve term while the hysteresis margin is not met
  logic [NumClasses-1:0] xoff_q;
  logic [NumClasses-1:0] half_only_b_q;
  logic [NumClasses-1:0] half_only_c_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xoff_q <= '0;
      half_only_b_q <= '0;
      half_only_c_q <= '0;
    end else begin
      xoff_q <= xoff;
      for (int c = 0; c < NumClasses; c++) half_only_b_q[c] <= drained[c] && margin[c] >= 0;
      half_only_c_q <= half_only_b_q;
    end
  end

  c_xoff_rise :
  cover property (disable iff (!rst_n) (xoff & ~xoff_q) != '0);

  c_xon_half_reserve :
  cover property (disable iff (!rst_n) (xoff_q & ~xoff & lossless & half_only_c_q) != '0);

  // uncorrectable errors and the fence
  c_dbe_free_list :
  cover property (disable iff (!rst_n) dbe && dbe_mem == MemFreeList);

  c_dbe_refcount :
  cover property (disable iff (!rst_n) dbe && dbe_mem == MemRefCount);

  c_dbe_next_ptr :
  cover property (disable iff (!rst_n) dbe && dbe_mem == MemNextPtr);

  c_dbe_two_memories :
  cover property (disable iff (!rst_n) dbe && !$onehot(dbe_mask));

  c_fence_paused_and_running :
  cover property (disable iff (!rst_n) fenced && !$past(
      fenced
  ) && (lossless & xoff) != '0 && (lossless & ~xoff) != '0);

  c_lossless_change_fenced :
  cover property (disable iff (!rst_n) fenced && $past(fenced) && lossless != $past(lossless));

`endif

endmodule

bind mv_admission mv_admission_checker u_admission_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_req      (alloc.req),
    .rsp_valid      (rsp_valid_q),
    .rsp_ok         (rsp_ok_q),
    .rsp_ptr        (rsp_ptr_q),
    .init_valid     (refcnt.init_valid),
    .init_ptr       (refcnt.init_ptr),
    .dec_valid      (refcnt.dec_valid),
    .dec_ptr        (refcnt.dec_ptr),
    .release_valid  (refcnt.release_valid),
    .release_ptr    (refcnt.release_ptr),
    .flush_valid    (refcnt.flush_valid),
    .flush_ptr      (refcnt.flush_ptr),
    .discard_valid  (alloc.discard_valid),
    .discard_ptr    (alloc.discard_ptr),
    .answer_valid   (answer_admit_q && !pop_double_error),
    .pop_ptr        (pop_ptr),
    .zero_valid     (rc_free_valid),
    .zero_ptr       (rc_free_ptr),
    .push_valid     (push_valid),
    .push_ptr       (push_ptr),
    .fresh_used     (fresh_used),
    .free_level     (free_level),
    .used           (used_q),
    .returning      (returning_q),
    .queue_overflow (queue_overflow),
    .class_collision(class_collision),
    .underflow      (rc_underflow),
    .flush_overflow (rc_flush_overflow),
    .fenced         (fence_q),
    .dbe            (dbe_q),
    .dbe_mem        (dbe_mem_q),
    .dbe_mask       (dbe_mask_q),
    .lossless       (cfg.active.lossless),
    .xoff           (xoff),
    .limit_bits     (limit.at_limit),
    .admit          (admit),
    .req_class      (alloc.req_class),
    .charge_headroom(charge_headroom),
    .below          (below_q),
    .room           (room_q),
    .alpha          (cfg.active.alpha),
    .head           (head_q),
    .headroom       (cfg.active.headroom),
    .drained        (drained_a_q),
    .margin         (margin_a_q),
    .init_count     (refcnt.init_count)
);
