// stands in for the rtl admission unit so that every input tile runs on its
// synthesized netlist, which was mapped for the tile's own row 0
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

  if (Index != 0) begin : g_index
    $error("the admission netlist serves row 0 of a tile only");
  end

  logic [NumMems*SbeCountWidth-1:0] sbe_count;

  for (genvar mem = 0; mem < NumMems; mem++) begin : g_mem
    assign err.sbe_count[Index][mem] = sbe_count[mem*SbeCountWidth+:SbeCountWidth];
  end

  mv_admission_pnr_top u_netlist (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_start         (slot.slot_start),
      .phase              (slot.phase),
      .slot_count         (slot.slot_count),
      .cfg_active         (cfg.active),
      .out_active         (cfg.out_active),
      .alloc_req          (alloc.req),
      .alloc_class        (alloc.req_class),
      .alloc_rsp_valid    (alloc.rsp_valid),
      .alloc_rsp_ok       (alloc.rsp_ok),
      .alloc_rsp_ptr      (alloc.rsp_ptr),
      .discard_valid      (alloc.discard_valid),
      .discard_ptr        (alloc.discard_ptr),
      .discard_class      (alloc.discard_class),
      .init_valid         (refcnt.init_valid),
      .init_ptr           (refcnt.init_ptr),
      .init_count         (refcnt.init_count),
      .release_valid      (refcnt.release_valid),
      .release_ptr        (refcnt.release_ptr),
      .dec_valid          (refcnt.dec_valid),
      .dec_ptr            (refcnt.dec_ptr),
      .dec_count          (refcnt.dec_count),
      .flush_valid        (refcnt.flush_valid),
      .flush_ptr          (refcnt.flush_ptr),
      .link_sbe_count     (ecc_link.sbe_count),
      .link_dbe           (ecc_link.dbe),
      .link_dbe_addr      (ecc_link.dbe_addr),
      .link_fenced        (ecc_link.fenced),
      .link_inject_valid  (ecc_link.inject_valid),
      .link_inject_double (ecc_link.inject_double),
      .err_sbe_count      (sbe_count),
      .err_dbe            (err.dbe[Index]),
      .err_dbe_mem        (err.dbe_mem[Index]),
      .err_dbe_mask       (err.dbe_mask[Index]),
      .err_dbe_addr       (err.dbe_addr[Index]),
      .inject_valid       (err.inject_valid && err.inject_input == port_t'(Index)),
      .inject_mem         (err.inject_mem),
      .inject_double      (err.inject_double),
      .tile_fenced        (sched.fenced[Index]),
      .stats_buf_used     (stats.buf_used[Index]),
      .stats_lossless_drop(stats.lossless_drop[Index]),
      .xoff               (xoff),
      .at_limit           (limit.at_limit)
  );

endmodule
