module mv_admission_pnr_top
  import mv_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    slot_start,
    input  phase_t                                  phase,
    input  slot_count_t                             slot_count,
    input  cfg_t                                    cfg_active,
    input  port_mask_t                              out_active,
    input  logic                                    alloc_req,
    input  class_t                                  alloc_class,
    output logic                                    alloc_rsp_valid,
    output logic                                    alloc_rsp_ok,
    output ptr_t                                    alloc_rsp_ptr,
    input  logic                                    discard_valid,
    input  ptr_t                                    discard_ptr,
    input  class_t                                  discard_class,
    input  logic                                    init_valid,
    input  ptr_t                                    init_ptr,
    input  refcount_t                               init_count,
    input  logic                                    release_valid,
    input  ptr_t                                    release_ptr,
    input  logic                                    dec_valid,
    input  ptr_t                                    dec_ptr,
    input  refcount_t                               dec_count,
    input  logic                                    flush_valid,
    input  ptr_t                                    flush_ptr,
    input  sbe_count_t                              link_sbe_count,
    input  logic                                    link_dbe,
    input  ptr_t                                    link_dbe_addr,
    output logic                                    link_fenced,
    output logic                                    link_inject_valid,
    output logic                                    link_inject_double,
    output logic        [NumMems*SbeCountWidth-1:0] err_sbe_count,
    output logic                                    err_dbe,
    output mem_id_t                                 err_dbe_mem,
    output mem_mask_t                               err_dbe_mask,
    output ptr_t                                    err_dbe_addr,
    input  logic                                    inject_valid,
    input  mem_id_t                                 inject_mem,
    input  logic                                    inject_double,
    output logic                                    tile_fenced,
    output len_t                                    stats_buf_used,
    output logic                                    stats_lossless_drop,
    output logic        [           NumClasses-1:0] xoff,
    output logic        [           NumClasses-1:0] at_limit
);

  localparam int Row = 0;

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_sched_if sched ();
  mv_err_if err ();
  mv_stats_if stats ();
  mv_alloc_if alloc ();
  mv_refcnt_if refcnt ();
  mv_ecc_link_if ecc_link ();
  mv_limit_if limit ();

  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign cfg.active = cfg_active;
  assign cfg.out_active = out_active;

  assign alloc.req = alloc_req;
  assign alloc.req_class = alloc_class;
  assign alloc_rsp_valid = alloc.rsp_valid;
  assign alloc_rsp_ok = alloc.rsp_ok;
  assign alloc_rsp_ptr = alloc.rsp_ptr;
  assign alloc.discard_valid = discard_valid;
  assign alloc.discard_ptr = discard_ptr;
  assign alloc.discard_class = discard_class;

  assign refcnt.init_valid = init_valid;
  assign refcnt.init_ptr = init_ptr;
  assign refcnt.init_count = init_count;
  assign refcnt.release_valid = release_valid;
  assign refcnt.release_ptr = release_ptr;
  assign refcnt.dec_valid = dec_valid;
  assign refcnt.dec_ptr = dec_ptr;
  assign refcnt.dec_count = dec_count;
  assign refcnt.flush_valid = flush_valid;
  assign refcnt.flush_ptr = flush_ptr;

  assign ecc_link.sbe_count = link_sbe_count;
  assign ecc_link.dbe = link_dbe;
  assign ecc_link.dbe_addr = link_dbe_addr;
  assign link_fenced = ecc_link.fenced;
  assign link_inject_valid = ecc_link.inject_valid;
  assign link_inject_double = ecc_link.inject_double;

  // the switch decodes the injected input, as for the tile
  assign err.inject_valid = inject_valid;
  assign err.inject_input = port_t'(Row);
  assign err.inject_mem = inject_mem;
  assign err.inject_double = inject_double;

  for (genvar mem = 0; mem < NumMems; mem++) begin : g_mem
    assign err_sbe_count[mem*SbeCountWidth+:SbeCountWidth] = err.sbe_count[Row][mem];
  end
  assign err_dbe = err.dbe[Row];
  assign err_dbe_mem = err.dbe_mem[Row];
  assign err_dbe_mask = err.dbe_mask[Row];
  assign err_dbe_addr = err.dbe_addr[Row];

  assign tile_fenced = sched.fenced[Row];
  assign stats_buf_used = stats.buf_used[Row];
  assign stats_lossless_drop = stats.lossless_drop[Row];
  assign at_limit = limit.at_limit;

  mv_admission #(
      .Index(Row)
  ) u_admission (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot.unit),
      .cfg     (cfg.unit),
      .alloc   (alloc.admission),
      .refcnt  (refcnt.admission),
      .ecc_link(ecc_link.admission),
      .err     (err.admission),
      .sched   (sched.admission),
      .stats   (stats.admission),
      .limit   (limit.admission),
      .xoff    (xoff)
  );

endmodule
