module mv_admission
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_alloc_if.admission alloc,
    mv_refcnt_if.admission refcnt,
    mv_ecc_link_if.admission ecc_link,
    mv_err_if.admission err,
    mv_sched_if.admission sched,
    mv_stats_if.admission stats,
    mv_limit_if.admission limit,
    output logic [NumClasses-1:0] xoff
);

  localparam int SharedWidth = LenWidth + 3;
  localparam int ReserveWidth = LenWidth + 4;
  localparam int MarginWidth = LenWidth + 2;
  localparam int ScaledWidth = LenWidth + 7;
  localparam int LimitWidth = ScaledWidth + 1;
  localparam int FractionBits = 6;

  typedef logic [SharedWidth-1:0] shared_t;
  typedef logic [ReserveWidth-1:0] reserve_t;
  typedef logic signed [MarginWidth-1:0] margin_t;
  typedef logic [ScaledWidth-1:0] scaled_t;
  typedef logic [LimitWidth-1:0] limit_t;
  typedef logic [1:0] drop_count_t;

  // admission rule, the single place where a cell is accepted or refused
  function automatic logic admit_cell(input logic fenced, input logic free_cell,
                                      input logic below_reserved, input logic shared_room,
                                      input logic headroom_room);
    return !fenced && free_cell && (below_reserved || shared_room || headroom_room);
  endfunction

  // v < max(0, pool - shared_sum) without forming the free pool first
  function automatic logic below_free_pool(input scaled_t value, input shared_t shared_sum,
                                           input len_t pool);
    return limit_t'(value) + limit_t'(shared_sum) < limit_t'(pool);
  endfunction

  logic fence_q;

  logic inject_here;
  logic next_inject_q;
  logic next_inject_double_q;

  logic free_available;
  ptr_t pop_ptr;
  logic pop_single_error;
  logic pop_double_error;
  ptr_t pop_addr;
  logic push_valid;
  ptr_t push_ptr;
  len_t fresh_used;
  len_t free_level;

  logic rc_free_valid;
  ptr_t rc_free_ptr;
  logic rc_single_error;
  logic rc_double_error;
  ptr_t rc_error_addr;
  logic rc_underflow;
  logic rc_flush_overflow;

  logic uncount_valid;
  class_t uncount_class;
  logic discard;
  logic queue_overflow;
  logic class_collision;

  logic admit;
  logic charge_headroom;
  logic answer_valid_q;
  logic answer_admit_q;
  class_t answer_class_q;
  logic answer_lossless_q;
  logic answer_ok;
  logic undo;
  logic lossless_drop_q;

  logic rsp_valid_q;
  logic rsp_ok_q;
  ptr_t rsp_ptr_q;

  // class counts, use[c] is net_q[c] + head_q[c]
  len_t net_q[NumClasses];
  len_t head_q[NumClasses];
  len_t used_q;
  len_t returning_q;

  // limit pipeline, stage a
  logic [NumClasses-1:0] headroom_room_a_q;
  logic [NumClasses-1:0] headroom_empty_a_q;
  len_t shared_a_q[NumClasses];
  margin_t margin_a_q[NumClasses];
  logic [NumClasses-1:0] drained_a_q;
  alpha_t alpha_a_q[NumClasses];
  logic [NumClasses-1:0] lossless_a_q;
  logic [NumClasses-1:0] below_a_q;
  logic [NumClasses-1:0] below_next_a_q;
  reserve_t reserve_a_q;

  // stage b
  shared_t shared_sum_b_q;
  scaled_t room_scaled_b_q[NumClasses];
  scaled_t room_next_scaled_b_q[NumClasses];
  scaled_t xon_scaled_b_q[NumClasses];
  logic [NumClasses-1:0] xon_any_b_q;
  logic [NumClasses-1:0] lossless_b_q;
  logic [NumClasses-1:0] below_b_q;
  logic [NumClasses-1:0] below_next_b_q;
  logic [NumClasses-1:0] headroom_room_b_q;
  logic [NumClasses-1:0] headroom_empty_b_q;
  len_t pool_b_q;

  // stage c
  logic [NumClasses-1:0] room;
  logic [NumClasses-1:0] room_own_next;
  logic [NumClasses-1:0] room_pool_next;
  logic [NumClasses-1:0] xon;
  logic [NumClasses-1:0] below_q;
  logic [NumClasses-1:0] room_q;
  logic [NumClasses-1:0] headroom_room_q;
  logic [NumClasses-1:0] lossless_q;
  logic [NumClasses-1:0] xoff_q;

  // xoff rise on the counts after an admission
  logic charge_net;
  logic charge_shared;
  logic [NumClasses-1:0] reached;
  logic [NumClasses-1:0] admit_touch;
  logic [NumClasses-1:0] touch_1_q;
  logic [NumClasses-1:0] touch_2_q;
  logic [NumClasses-1:0] xon_settled;

  // admission limit of the lossy classes, for the input-side mark
  logic late_net;
  class_t late_class;
  logic late_shared;
  logic [NumClasses-1:0] lossy_reached;
  logic net_1_q;
  logic net_2_q;
  class_t net_class_1_q;
  class_t net_class_2_q;
  logic [NumClasses-1:0] lossy_q;
  logic [NumClasses-1:0] at_limit_q;
  logic filled_a_q;
  logic filled_b_q;

  logic dbe_q;
  mem_id_t dbe_mem_q;
  mem_mask_t dbe_found;
  mem_mask_t dbe_mask_q;
  ptr_t dbe_addr_q;

  // error injection
  assign inject_here = err.inject_valid && (err.inject_input == port_t'(Index));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_inject_q <= 1'b0;
      next_inject_double_q <= 1'b0;
    end else begin
      next_inject_q <= inject_here && (err.inject_mem == MemNextPtr);
      next_inject_double_q <= err.inject_double;
    end
  end

  // allocation request
  assign admit = alloc.req && admit_cell(
      fence_q,
      free_available,
      below_q[alloc.req_class],
      room_q[alloc.req_class],
      lossless_q[alloc.req_class] && headroom_room_q[alloc.req_class]
  );
  assign charge_headroom = !below_q[alloc.req_class] && !room_q[alloc.req_class];

  mv_free_list u_free_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .available       (free_available),
      .pop             (admit),
      .pop_ptr         (pop_ptr),
      .pop_single_error(pop_single_error),
      .pop_double_error(pop_double_error),
      .pop_addr        (pop_addr),
      .push            (push_valid),
      .push_ptr        (push_ptr),
      .inject_arm      (inject_here && (err.inject_mem == MemFreeList)),
      .inject_double   (err.inject_double),
      .fresh_used      (fresh_used),
      .level           (free_level)
  );

  // allocation answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
      answer_admit_q <= 1'b0;
    end else begin
      answer_valid_q <= alloc.req;
      answer_admit_q <= admit;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc.req) begin
      answer_class_q <= alloc.req_class;
      answer_lossless_q <= lossless_q[alloc.req_class];
    end
  end

  // a popped word with a double-bit error, or a fence raised meanwhile, is refused
  assign answer_ok = answer_admit_q && !pop_double_error && !fence_q;
  assign undo = answer_admit_q && !answer_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_ok_q <= 1'b0;
      lossless_drop_q <= 1'b0;
    end else begin
      rsp_valid_q <= answer_valid_q;
      rsp_ok_q <= answer_ok;
      lossless_drop_q <= answer_valid_q && !answer_ok && answer_lossless_q;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_valid_q) rsp_ptr_q <= pop_ptr;
  end

  assign alloc.rsp_valid = rsp_valid_q;
  assign alloc.rsp_ok = rsp_ok_q;
  assign alloc.rsp_ptr = rsp_ptr_q;

  // reference counts
  mv_refcount u_refcount (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_valid    (refcnt.init_valid),
      .init_ptr      (refcnt.init_ptr),
      .init_count    (refcnt.init_count),
      .dec_valid     (refcnt.dec_valid),
      .dec_ptr       (refcnt.dec_ptr),
      .dec_count     (refcnt.dec_count),
      .flush_valid   (refcnt.flush_valid),
      .flush_ptr     (refcnt.flush_ptr),
      .inject_arm    (inject_here && (err.inject_mem == MemRefCount)),
      .inject_double (err.inject_double),
      .free_valid    (rc_free_valid),
      .free_ptr      (rc_free_ptr),
      .single_error  (rc_single_error),
      .double_error  (rc_double_error),
      .error_addr    (rc_error_addr),
      .underflow     (rc_underflow),
      .flush_overflow(rc_flush_overflow)
  );

  // freed cells back to the free list
  mv_admission_release u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .fenced           (fence_q),
      .class_write      (answer_ok),
      .class_write_ptr  (pop_ptr),
      .class_write_class(answer_class_q),
      .release_valid    (refcnt.release_valid),
      .release_ptr      (refcnt.release_ptr),
      .zero_valid       (rc_free_valid),
      .zero_ptr         (rc_free_ptr),
      .discard_valid    (alloc.discard_valid),
      .discard_ptr      (alloc.discard_ptr),
      .uncount_valid    (uncount_valid),
      .uncount_class    (uncount_class),
      .push_valid       (push_valid),
      .push_ptr         (push_ptr),
      .queue_overflow   (queue_overflow),
      .class_collision  (class_collision)
  );

  // A discarded cell comes with its class, so its count falls in the cycle
  // after the discard without the class lookup of the free queue.
  assign discard = alloc.discard_valid && !fence_q;

  // class counts, raised at the decision and lowered at the free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) begin
        net_q[c]  <= '0;
        head_q[c] <= '0;
      end
      used_q <= '0;
      returning_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        logic raise;
        drop_count_t falls;
        drop_count_t head_falls;
        drop_count_t net_falls;
        raise = admit && (alloc.req_class == class_t'(c));
        falls = drop_count_t'(uncount_valid && (uncount_class == class_t'(c)))
            + drop_count_t'(undo && (answer_class_q == class_t'(c)))
            + drop_count_t'(discard && (alloc.discard_class == class_t'(c)));
        // a freed cell is taken off the headroom charge first
        if (head_q[c] >= len_t'(falls)) head_falls = falls;
        else head_falls = drop_count_t'(head_q[c]);
        net_falls = falls - head_falls;
        head_q[c] <= head_q[c] + len_t'(raise && charge_headroom) - len_t'(head_falls);
        net_q[c]  <= net_q[c] + len_t'(raise && !charge_headroom) - len_t'(net_falls);
      end
      used_q <= used_q + len_t'(admit) - len_t'(uncount_valid) - len_t'(undo) - len_t'(discard);
      returning_q <= returning_q + len_t'(uncount_valid) + len_t'(discard) - len_t'(push_valid);
    end
  end

  // The limits take three registered stages, and a decision uses the counts
  // and configuration of one cycle throughout. It sees every earlier
  // allocation because requests are at least SlotCycles apart.

  // stage a, per class terms and the reserved cells
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headroom_room_a_q <= '0;
      headroom_empty_a_q <= '0;
      drained_a_q <= '0;
      lossless_a_q <= '0;
      below_a_q <= '0;
      below_next_a_q <= '0;
      reserve_a_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        shared_a_q[c] <= '0;
        margin_a_q[c] <= '0;
        alpha_a_q[c]  <= '0;
      end
    end else begin
      reserve_t reserve;
      reserve = '0;
      for (int c = 0; c < NumClasses; c++) begin
        len_t reserved;
        len_t use_now;
        reserved = cfg.active.reserved_min[c];
        use_now  = net_q[c] + head_q[c];
        below_a_q[c] <= net_q[c] < reserved;
        below_next_a_q[c] <= {1'b0, net_q[c]} + 1'b1 < {1'b0, reserved};
        headroom_room_a_q[c] <= head_q[c] < cfg.active.headroom[c];
        headroom_empty_a_q[c] <= head_q[c] == '0;
        shared_a_q[c] <= (net_q[c] > reserved) ? net_q[c] - reserved : '0;
        margin_a_q[c] <= margin_t'(use_now) + margin_t'(cfg.active.xon_hysteresis)
            - margin_t'(reserved) - margin_t'(1);
        drained_a_q[c] <= use_now <= (reserved >> 1);
        alpha_a_q[c] <= cfg.active.alpha[c];
        lossless_a_q[c] <= cfg.active.lossless[c];
        reserve = reserve + reserve_t'(reserved)
            + (cfg.active.lossless[c] ? reserve_t'(cfg.active.headroom[c]) : '0);
      end
      reserve_a_q <= reserve;
    end
  end

  // stage b, shared sum, pool and the alpha scaling
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shared_sum_b_q <= '0;
      xon_any_b_q <= '0;
      lossless_b_q <= '0;
      below_b_q <= '0;
      below_next_b_q <= '0;
      headroom_room_b_q <= '0;
      headroom_empty_b_q <= '0;
      pool_b_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        room_scaled_b_q[c] <= '0;
        room_next_scaled_b_q[c] <= '0;
        xon_scaled_b_q[c] <= '0;
      end
    end else begin
      shared_t shared_sum;
      shared_sum = '0;
      for (int c = 0; c < NumClasses; c++) begin
        shared_sum = shared_sum + shared_t'(shared_a_q[c]);
        // 64 x v < F x 2^alpha is (64 x v) >> alpha < F for integers
        room_scaled_b_q[c] <= scaled_t'({shared_a_q[c], FractionBits'(0)}) >> alpha_a_q[c];
        room_next_scaled_b_q[c] <= scaled_t'({{1'b0, shared_a_q[c]} + 1'b1, FractionBits'(0)})
            >> alpha_a_q[c];
        // use <= reserved + floor(F x 2^alpha / 64) - hysteresis is
        // 64 x margin - 1 < F x 2^alpha, or margin <= 0
        xon_scaled_b_q[c] <= scaled_t'({margin_a_q[c][MarginWidth-2:0], {FractionBits{1'b1}}})
            >> alpha_a_q[c];
        xon_any_b_q[c] <= margin_a_q[c] < 0 || drained_a_q[c];
      end
      shared_sum_b_q <= shared_sum;
      lossless_b_q <= lossless_a_q;
      below_b_q <= below_a_q;
      below_next_b_q <= below_next_a_q;
      headroom_room_b_q <= headroom_room_a_q;
      headroom_empty_b_q <= headroom_empty_a_q;
      pool_b_q <= (reserve_a_q >= reserve_t'(CellsPerInput)) ? '0 :
          len_t'(reserve_t'(CellsPerInput) - reserve_a_q);
    end
  end

  // stage c, limits and xoff
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      room[c] = below_free_pool(room_scaled_b_q[c], shared_sum_b_q, pool_b_q);
      room_own_next[c] = below_free_pool(room_next_scaled_b_q[c], shared_sum_b_q + 1'b1, pool_b_q);
      room_pool_next[c] = below_free_pool(room_scaled_b_q[c], shared_sum_b_q + 1'b1, pool_b_q);
      xon[c] = headroom_empty_b_q[c] &&
          (xon_any_b_q[c] || below_free_pool(xon_scaled_b_q[c], shared_sum_b_q, pool_b_q));
    end
  end

  // The limit pipeline sees an admission three cycles late, so xoff is raised
  // from the admission itself. The stage b counts, which hold every earlier
  // admission, are advanced by the charge of this one, and the xon point of a
  // class the admission touches is ignored until the pipeline has caught up.
  assign charge_net = admit && !charge_headroom;
  assign charge_shared = charge_net && !below_b_q[alloc.req_class];

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic own;
      own = charge_net && (alloc.req_class == class_t'(c));
      if (own && below_b_q[c]) reached[c] = !below_next_b_q[c] && !room[c];
      else if (own) reached[c] = !room_own_next[c];
      else if (charge_shared) reached[c] = !below_b_q[c] && !room_pool_next[c];
      else reached[c] = !below_b_q[c] && !room[c];
      admit_touch[c] = charge_shared || (admit && (alloc.req_class == class_t'(c)));
    end
  end

  assign xon_settled = xon & ~admit_touch & ~touch_1_q & ~touch_2_q;

  // Reaching the limit wins over the xon point when both hold. A class with
  // headroom cells still charged stays paused, so that every pause starts with
  // its whole headroom. A fenced input drops every cell and never frees one,
  // so it pauses each lossless class until reset instead of following its
  // frozen counts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      below_q <= '0;
      room_q <= '0;
      headroom_room_q <= '0;
      lossless_q <= '0;
      xoff_q <= '0;
      touch_1_q <= '0;
      touch_2_q <= '0;
    end else begin
      below_q <= below_b_q;
      room_q <= room;
      headroom_room_q <= headroom_room_b_q;
      lossless_q <= lossless_b_q;
      xoff_q <= lossless_b_q & ({NumClasses{fence_q}} | reached | (xoff_q & ~xon_settled));
      touch_1_q <= admit_touch;
      touch_2_q <= touch_1_q;
    end
  end

  // The lossy limit is judged on the stage b counts, as xoff is, with the net charge of the
  // admission of this cycle or of the two before it added. Stage b holds neither of the last
  // two, and requests are SlotCycles apart, so at most one of the three is missing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      net_1_q <= 1'b0;
      net_2_q <= 1'b0;
      net_class_1_q <= '0;
      net_class_2_q <= '0;
    end else begin
      net_1_q <= charge_net;
      net_2_q <= net_1_q;
      net_class_1_q <= alloc.req_class;
      net_class_2_q <= net_class_1_q;
    end
  end

  assign late_net = charge_net || net_1_q || net_2_q;
  assign late_class = charge_net ? alloc.req_class : net_1_q ? net_class_1_q : net_class_2_q;
  assign late_shared = late_net && !below_b_q[late_class];

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic own;
      own = late_net && (late_class == class_t'(c));
      if (own && below_b_q[c]) lossy_reached[c] = !below_next_b_q[c] && !room[c];
      else if (own) lossy_reached[c] = !room_own_next[c];
      else if (late_shared) lossy_reached[c] = !below_b_q[c] && !room_pool_next[c];
      else lossy_reached[c] = !below_b_q[c] && !room[c];
    end
  end

  // The limit bits show the limit of the cycle before, which is xoff for a lossless class. The
  // stages hold their reset values, an empty pool, for two cycles after reset, so the lossy
  // limit waits for them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_a_q <= 1'b0;
      filled_b_q <= 1'b0;
      lossy_q <= '0;
      at_limit_q <= '0;
    end else begin
      filled_a_q <= 1'b1;
      filled_b_q <= filled_a_q;
      lossy_q <= filled_b_q ? ~lossless_b_q & lossy_reached : '0;
      at_limit_q <= xoff_q | lossy_q;
    end
  end

  assign limit.at_limit = at_limit_q;

  assign stats.buf_used[Index] = used_q;
  assign stats.lossless_drop[Index] = lossless_drop_q;
  // xoff is low throughout a reset, also before the first reset edge
  assign xoff = rst_n ? xoff_q : '0;

  // corrected errors per memory
  assign err.sbe_count[Index][MemFreeList] = sbe_count_t'(pop_single_error);
  assign err.sbe_count[Index][MemRefCount] = sbe_count_t'(rc_single_error);
  assign err.sbe_count[Index][MemNextPtr] = ecc_link.sbe_count;

  // uncorrectable errors and the fence
  always_comb begin
    dbe_found = '0;
    dbe_found[MemFreeList] = pop_double_error;
    dbe_found[MemRefCount] = rc_double_error;
    dbe_found[MemNextPtr] = ecc_link.dbe;
  end

  // Every memory that found an error is counted, but the first by priority
  // alone gives the memory and address of the sticky record.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbe_q <= 1'b0;
      dbe_mem_q <= MemFreeList;
      dbe_mask_q <= '0;
      dbe_addr_q <= '0;
      fence_q <= 1'b0;
    end else begin
      dbe_q <= dbe_found != '0;
      dbe_mask_q <= dbe_found;
      if (pop_double_error) begin
        dbe_mem_q  <= MemFreeList;
        dbe_addr_q <= pop_addr;
      end else if (rc_double_error) begin
        dbe_mem_q  <= MemRefCount;
        dbe_addr_q <= rc_error_addr;
      end else if (ecc_link.dbe) begin
        dbe_mem_q  <= MemNextPtr;
        dbe_addr_q <= ecc_link.dbe_addr;
      end
      if (dbe_found != '0) fence_q <= 1'b1;
    end
  end

  assign err.dbe[Index] = dbe_q;
  assign err.dbe_mem[Index] = dbe_mem_q;
  assign err.dbe_mask[Index] = dbe_mask_q;
  assign err.dbe_addr[Index] = dbe_addr_q;

  assign sched.fenced[Index] = fence_q;
  assign ecc_link.fenced = fence_q;
  assign ecc_link.inject_valid = next_inject_q;
  assign ecc_link.inject_double = next_inject_double_q;

endmodule
