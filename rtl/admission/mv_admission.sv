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
    output logic [NumClasses-1:0] xoff
);

  localparam int SharedWidth = LenWidth + 3;
  localparam int PendingWidth = 3;

  typedef logic [SharedWidth-1:0] shared_t;
  typedef logic [PendingWidth-1:0] pending_t;

  // admission rule, the single place where a cell is accepted or refused
  function automatic logic admit_cell(input logic fenced, input logic free_cell,
                                      input logic below_reserved, input logic shared_room);
    return !fenced && free_cell && (below_reserved || shared_room);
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

  logic uncount_valid;
  class_t uncount_class;
  logic queue_overflow;
  logic class_collision;

  logic admit;
  logic answer_valid_q;
  logic answer_admit_q;
  class_t answer_class_q;
  logic answer_ok;
  logic undo;

  logic rsp_valid_q;
  logic rsp_ok_q;
  ptr_t rsp_ptr_q;

  len_t use_q[NumClasses];
  len_t used_q;
  len_t returning_q;
  logic [NumClasses-1:0] below_q;
  shared_t excess_q[NumClasses];
  shared_t excess_pair_q[NumClasses/2];
  shared_t reserved_pair_q[NumClasses/2];
  shared_t pool_q;
  shared_t shared_use;
  shared_t reserved_sum;
  logic shared_room_q;

  logic dbe_q;
  mem_id_t dbe_mem_q;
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
      fence_q, free_available, below_q[alloc.req_class], shared_room_q
  );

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
    if (alloc.req) answer_class_q <= alloc.req_class;
  end

  // a popped word with a double-bit error, or a fence raised meanwhile, is refused
  assign answer_ok = answer_admit_q && !pop_double_error && !fence_q;
  assign undo = answer_admit_q && !answer_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_ok_q <= 1'b0;
    end else begin
      rsp_valid_q <= answer_valid_q;
      rsp_ok_q <= answer_ok;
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
      .clk          (clk),
      .rst_n        (rst_n),
      .init_valid   (refcnt.init_valid),
      .init_ptr     (refcnt.init_ptr),
      .init_count   (refcnt.init_count),
      .dec_valid    (refcnt.dec_valid),
      .dec_ptr      (refcnt.dec_ptr),
      .dec_count    (refcnt.dec_count),
      .inject_arm   (inject_here && (err.inject_mem == MemRefCount)),
      .inject_double(err.inject_double),
      .free_valid   (rc_free_valid),
      .free_ptr     (rc_free_ptr),
      .single_error (rc_single_error),
      .double_error (rc_double_error),
      .error_addr   (rc_error_addr),
      .underflow    (rc_underflow)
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
      .uncount_valid    (uncount_valid),
      .uncount_class    (uncount_class),
      .push_valid       (push_valid),
      .push_ptr         (push_ptr),
      .queue_overflow   (queue_overflow),
      .class_collision  (class_collision)
  );

  // class use, raised at the decision and lowered at the free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) use_q[c] <= '0;
      used_q <= '0;
      returning_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        use_q[c] <= use_q[c] + len_t'(admit && (alloc.req_class == class_t'(c)))
            - len_t'(uncount_valid && (uncount_class == class_t'(c)))
            - len_t'(undo && (answer_class_q == class_t'(c)));
      end
      used_q <= used_q + len_t'(admit) - len_t'(uncount_valid) - len_t'(undo);
      returning_q <= returning_q + len_t'(uncount_valid) - len_t'(push_valid);
    end
  end

  assign shared_use = excess_pair_q[0] + excess_pair_q[1] + excess_pair_q[2] + excess_pair_q[3];
  assign reserved_sum = reserved_pair_q[0] + reserved_pair_q[1] + reserved_pair_q[2]
      + reserved_pair_q[3];

  // Shared use is summed over three registered stages. A decision sees the
  // previous allocation because requests are at least SlotCycles apart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      below_q <= '0;
      shared_room_q <= 1'b0;
      pool_q <= '0;
      for (int c = 0; c < NumClasses; c++) excess_q[c] <= '0;
      for (int pair = 0; pair < NumClasses / 2; pair++) begin
        excess_pair_q[pair]   <= '0;
        reserved_pair_q[pair] <= '0;
      end
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        below_q[c] <= use_q[c] < cfg.active.reserved_min[c];
        excess_q[c] <= (use_q[c] > cfg.active.reserved_min[c]) ?
            shared_t'(use_q[c]) - shared_t'(cfg.active.reserved_min[c]) : '0;
      end
      for (int pair = 0; pair < NumClasses / 2; pair++) begin
        excess_pair_q[pair] <= excess_q[2*pair] + excess_q[2*pair+1];
        reserved_pair_q[pair] <= shared_t'(cfg.active.reserved_min[2*pair])
            + shared_t'(cfg.active.reserved_min[2*pair+1]);
      end
      shared_room_q <= shared_use < pool_q;
      pool_q <= (reserved_sum >= shared_t'(CellsPerInput)) ? '0 :
          shared_t'(CellsPerInput) - reserved_sum;
    end
  end

  assign stats.buf_used[Index] = used_q;
  assign xoff = '0;

  // corrected errors per memory
  assign err.sbe_count[Index][MemFreeList] = sbe_count_t'(pop_single_error);
  assign err.sbe_count[Index][MemRefCount] = sbe_count_t'(rc_single_error);
  assign err.sbe_count[Index][MemNextPtr] = ecc_link.sbe_count;

  // FLOW-STUB: flow control is not built yet
  assign stats.lossless_drop[Index] = 1'b0;
  /* verilator lint_off UNUSEDSIGNAL */
  logic flush_unused;
  assign flush_unused = ^{refcnt.flush_valid, refcnt.flush_ptr};
  /* verilator lint_on UNUSEDSIGNAL */

  // uncorrectable errors and the fence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbe_q <= 1'b0;
      dbe_mem_q <= MemFreeList;
      dbe_addr_q <= '0;
      fence_q <= 1'b0;
    end else begin
      dbe_q <= pop_double_error || rc_double_error || ecc_link.dbe;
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
      if (pop_double_error || rc_double_error || ecc_link.dbe) fence_q <= 1'b1;
    end
  end

  assign err.dbe[Index] = dbe_q;
  assign err.dbe_mem[Index] = dbe_mem_q;
  assign err.dbe_addr[Index] = dbe_addr_q;

  assign sched.fenced[Index] = fence_q;
  assign ecc_link.fenced = fence_q;
  assign ecc_link.inject_valid = next_inject_q;
  assign ecc_link.inject_double = next_inject_double_q;

endmodule
