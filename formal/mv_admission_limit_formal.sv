module mv_admission_limit_formal
  import mv_pkg::*;
(
    input logic clk,
    input logic reset_any,
    input logic slot_start_any,
    input phase_t phase_any,
    input slot_count_t slot_count_any,
    input cfg_t active_any,
    input port_mask_t out_active_any,
    input logic req_any,
    input class_t req_class_any,
    input logic discard_valid_any,
    input ptr_t discard_ptr_any,
    input class_t discard_class_any,
    input logic init_valid_any,
    input ptr_t init_ptr_any,
    input refcount_t init_count_any,
    input logic release_valid_any,
    input ptr_t release_ptr_any,
    input logic dec_valid_any,
    input ptr_t dec_ptr_any,
    input refcount_t dec_count_any,
    input logic flush_valid_any,
    input ptr_t flush_ptr_any,
    input sbe_count_t sbe_count_any,
    input logic dbe_any,
    input ptr_t dbe_addr_any,
    input logic inject_valid_any,
    input port_t inject_input_any,
    input mem_id_t inject_mem_any,
    input logic inject_double_any
);

  // reset in the first cycle, and again whenever reset_any is set
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= !reset_any;

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_alloc_if alloc ();
  mv_refcnt_if refcnt ();
  mv_ecc_link_if ecc_link ();
  mv_err_if err ();
  mv_sched_if sched ();
  mv_stats_if stats ();
  mv_limit_if limit ();
  logic [NumClasses-1:0] xoff;

  // every input free
  assign slot.slot_start = slot_start_any;
  assign slot.phase = phase_any;
  assign slot.slot_count = slot_count_any;
  assign cfg.active = active_any;
  assign cfg.out_active = out_active_any;
  assign alloc.req = req_any;
  assign alloc.req_class = req_class_any;
  assign alloc.discard_valid = discard_valid_any;
  assign alloc.discard_ptr = discard_ptr_any;
  assign alloc.discard_class = discard_class_any;
  assign refcnt.init_valid = init_valid_any;
  assign refcnt.init_ptr = init_ptr_any;
  assign refcnt.init_count = init_count_any;
  assign refcnt.release_valid = release_valid_any;
  assign refcnt.release_ptr = release_ptr_any;
  assign refcnt.dec_valid = dec_valid_any;
  assign refcnt.dec_ptr = dec_ptr_any;
  assign refcnt.dec_count = dec_count_any;
  assign refcnt.flush_valid = flush_valid_any;
  assign refcnt.flush_ptr = flush_ptr_any;
  assign ecc_link.sbe_count = sbe_count_any;
  assign ecc_link.dbe = dbe_any;
  assign ecc_link.dbe_addr = dbe_addr_any;
  assign err.inject_valid = inject_valid_any;
  assign err.inject_input = inject_input_any;
  assign err.inject_mem = inject_mem_any;
  assign err.inject_double = inject_double_any;

  mv_admission #(
      .Index(0)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot),
      .cfg     (cfg),
      .alloc   (alloc),
      .refcnt  (refcnt),
      .ecc_link(ecc_link),
      .err     (err),
      .sched   (sched),
      .stats   (stats),
      .limit   (limit),
      .xoff    (xoff)
  );

  // net charges of the two cycles before
  logic charge_1_q;
  logic charge_2_q;

  always_ff @(posedge clk) begin
    charge_1_q <= dut.charge_net;
    charge_2_q <= charge_1_q;
  end

  // The lossy limit reads the late charge flags only once both limit stages are filled. From
  // then on the flags must hold the net charges of the last two cycles whatever their reset value.
  always_comb begin
    if (rst_n && dut.filled_b_q) begin
      a_late_charges : assert (dut.net_1_q == charge_1_q && dut.net_2_q == charge_2_q);
    end
  end

endmodule
