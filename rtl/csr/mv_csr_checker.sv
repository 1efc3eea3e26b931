module mv_csr_checker
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic [11:0] paddr,
    input logic pready,
    input logic pslverr,
    input logic [MarkSpanWidth-1:0] pwdata_mark_span,
    input logic pwdata_apply,
    input logic slot_ending,
    input logic apply_pending_q,
    input cfg_t shadow,
    input cfg_t active_q,
    input logic sweep_done,
    input logic group_wr_valid,
    input logic group_rd_req,
    input logic inject_valid,
    input port_mask_t dbe,
    input logic sbe_any,
    input port_mask_t fenced_q,
    input logic [IntBits-1:0] int_status_q,
    input logic [IntBits-1:0] int_enable_q,
    input logic write,
    input logic refused,
    input logic lossless_unreserved,
    input logic [31:0] ecc_corrected_q,
    input logic irq
);

  localparam logic [11:0] AddrGroupData = 12'h084;
  localparam logic [11:0] AddrStatLow = 12'h0D4;
  localparam logic [11:0] AddrCtrl = 12'h010;
  localparam logic [11:0] AddrMarkCfg = 12'h180;
  localparam int StatReadLimit = 64;

  logic access;
  logic access_q;
  logic active_unreserved;

  always_comb begin
    active_unreserved = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (active_q.lossless[c] && active_q.reserved_min[c] == '0) active_unreserved = 1'b1;
    end
  end

  assign access = psel && penable;

  always_ff @(posedge clk) begin
    if (!rst_n) access_q <= 1'b0;
    else access_q <= access;
  end

  // refused writes, group-table waits and an access right after reset
  localparam logic [11:0] AddrDrrQuantum = 12'h060;
  logic reset_q;

  always_ff @(posedge clk) reset_q <= !rst_n;

  c_refused_quantum :
  cover property (@(posedge clk) disable iff (!rst_n)
      pslverr && paddr >= AddrDrrQuantum && paddr < AddrDrrQuantum + 12'(4 * NumClasses));

  c_refused_apply :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && paddr == AddrCtrl);

  c_group_data_sweep_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && !pready && paddr == AddrGroupData && !sweep_done);

  c_access_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) reset_q && psel);

  // apb handshake
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access)
  else $error("csr: pready outside an access phase");

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("csr: pready held for two cycles");

  a_ready_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !access_q && paddr != AddrGroupData && paddr != AddrStatLow |=> pready)
  else $error("csr: register access without pready in the next cycle");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("csr: pslverr without pready");

  // a counter read waits for one drain round at most
  int stat_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || pready || !(access && paddr == AddrStatLow)) stat_wait_q <= 0;
    else stat_wait_q <= stat_wait_q + 1;
  end

  a_stat_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stat_wait_q < StatReadLimit)
  else $error("csr: STAT_LOW read held pready low for %0d cycles", stat_wait_q);

  // refusals
  a_refused_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) refused |-> !write)
  else $error("csr: refused write took effect");

  a_quantum_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
    shadow.drr_quantum[0] != '0 && shadow.drr_quantum[1] != '0 && shadow.drr_quantum[2] != '0 &&
    shadow.drr_quantum[3] != '0 && shadow.drr_quantum[4] != '0 && shadow.drr_quantum[5] != '0 &&
    shadow.drr_quantum[6] != '0 && shadow.drr_quantum[7] != '0)
  else $error("csr: a shadow DRR quantum is zero");

  a_apply_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    write && paddr == AddrCtrl && pwdata_apply |-> !lossless_unreserved)
  else $error("csr: apply accepted with a lossless class lacking a reserved minimum");

  a_pending_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) apply_pending_q |-> !lossless_unreserved)
  else $error("csr: shadow lossless class without a reserved minimum while an apply waits");

  a_active_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !active_unreserved)
  else $error("csr: active lossless class without a reserved minimum");

  // apply
  a_apply_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_pending_q && slot_ending |=> !apply_pending_q && active_q == $past(
      shadow
  ))
  else $error("csr: apply did not copy the shadow set");

  // mark ramp width
  logic shadow_span_clipped;
  logic active_span_clipped;

  always_comb begin
    shadow_span_clipped = 1'b1;
    active_span_clipped = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      if (32'(shadow.mark_span[c]) > MarkSpanMax) shadow_span_clipped = 1'b0;
      if (32'(active_q.mark_span[c]) > MarkSpanMax) active_span_clipped = 1'b0;
    end
  end

  a_mark_span_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_span_clipped)
  else $error("csr: shadow mark span above %0d", MarkSpanMax);

  a_mark_span_active :
  assert property (@(posedge clk) disable iff (!rst_n) active_span_clipped)
  else $error("csr: active mark span above %0d", MarkSpanMax);

  c_mark_span_write_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      write && paddr >= AddrMarkCfg && paddr < AddrMarkCfg + 12'(4 * NumClasses) &&
      32'(pwdata_mark_span) > MarkSpanMax);

  a_active_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(apply_pending_q && slot_ending) |=> $stable(
      active_q
  ))
  else $error("csr: active set changed outside an apply");

  // group table and injection
  a_group_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) group_wr_valid || group_rd_req |-> sweep_done)
  else $error("csr: group access before the sweep ended");

  a_inject_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inject_valid |=> !inject_valid)
  else $error("csr: injection request longer than one cycle");

  // error records
  a_fence_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ((fenced_q & ($past(
      fenced_q
  ) | $past(
      dbe
  ))) == ($past(
      fenced_q
  ) | $past(
      dbe
  ))))
  else $error("csr: fence lost or not taken");

  a_dbe_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) dbe != '0 |=> int_status_q[0])
  else $error("csr: uncorrectable error not flagged");

  a_sbe_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) sbe_any |=> int_status_q[1])
  else $error("csr: corrected error not flagged");

  a_corrected_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ecc_corrected_q >= $past(
      ecc_corrected_q
  ))
  else $error("csr: corrected count went down");

  // outputs low from the first edge in reset
  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !irq)
  else $error("csr: irq high after a reset edge");

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("csr: pready high in reset");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((int_status_q & int_enable_q) != '0))
  else $error("csr: irq does not follow status and enable");

endmodule

bind mv_csr mv_csr_checker u_csr_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .paddr              (paddr),
    .pready             (pready),
    .pslverr            (pslverr),
    .pwdata_mark_span   (pwdata[MarkSpanLsb+:MarkSpanWidth]),
    .pwdata_apply       (pwdata[0]),
    .slot_ending        (slot_ending),
    .apply_pending_q    (apply_pending_q),
    .shadow             (shadow),
    .active_q           (active_q),
    .sweep_done         (group_cfg.sweep_done),
    .group_wr_valid     (group_wr_valid_q),
    .group_rd_req       (group_rd_req_q),
    .inject_valid       (inject_valid_q),
    .dbe                (err.dbe),
    .sbe_any            (sbe_any),
    .fenced_q           (fenced_q),
    .int_status_q       (int_status_q),
    .int_enable_q       (int_enable_q),
    .write              (write),
    .refused            (refused),
    .lossless_unreserved(lossless_unreserved),
    .ecc_corrected_q    (ecc_corrected_q),
    .irq                (irq)
);
