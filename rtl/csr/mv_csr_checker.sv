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
    input logic [1:0] int_status_q,
    input logic [1:0] int_enable_q,
    input logic [31:0] ecc_corrected_q,
    input logic irq
);

  localparam logic [11:0] AddrGroupData = 12'h084;

  logic access;
  logic access_q;

  assign access = psel && penable;

  always_ff @(posedge clk) begin
    if (!rst_n) access_q <= 1'b0;
    else access_q <= access;
  end

  // apb handshake
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access)
  else $error("csr: pready outside an access phase");

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("csr: pready held for two cycles");

  a_ready_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !access_q && paddr != AddrGroupData |=> pready)
  else $error("csr: register access without pready in the next cycle");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("csr: pslverr without pready");

  // apply
  a_apply_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_pending_q && slot_ending |=> !apply_pending_q && active_q == $past(
      shadow
  ))
  else $error("csr: apply did not copy the shadow set");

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

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((int_status_q & int_enable_q) != '0))
  else $error("csr: irq does not follow status and enable");

endmodule

bind mv_csr mv_csr_checker u_csr_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .paddr          (paddr),
    .pready         (pready),
    .pslverr        (pslverr),
    .slot_ending    (slot_ending),
    .apply_pending_q(apply_pending_q),
    .shadow         (shadow),
    .active_q       (active_q),
    .sweep_done     (group_cfg.sweep_done),
    .group_wr_valid (group_wr_valid_q),
    .group_rd_req   (group_rd_req_q),
    .inject_valid   (inject_valid_q),
    .dbe            (err.dbe),
    .sbe_any        (sbe_count != '0),
    .fenced_q       (fenced_q),
    .int_status_q   (int_status_q),
    .int_enable_q   (int_enable_q),
    .ecc_corrected_q(ecc_corrected_q),
    .irq            (irq)
);
