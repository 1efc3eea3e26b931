module mv_sched_synth_top
  import mv_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         slot_start,
    input  phase_t                                       phase,
    input  slot_count_t                                  slot_count,
    input  port_mask_t                                   out_enable,
    input  logic        [NumPorts*NumPorts*LenWidth-1:0] voq_len,
    input  logic        [NumPorts*NumPorts*KeyWidth-1:0] voq_key,
    input  port_mask_t                                   fenced,
    input  logic        [         NumPorts*NumPorts-1:0] ext_cand,
    input  port_mask_t                                   credit_return,
    output port_mask_t                                   match_valid,
    output logic        [        NumPorts*PortWidth-1:0] match_out,
    output port_mask_t                                   commit_valid,
    output logic        [         NumPorts*NumPorts-1:0] commit_bitmap,
    output port_mask_t                                   src_valid,
    output logic        [        NumPorts*PortWidth-1:0] src
);

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_sched_if sched ();
  mv_credit_if credit ();

  // flat ports to interfaces
  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign cfg.active = '{out_enable: out_enable, default: '0};
  assign cfg.out_active = out_enable;
  assign sched.fenced = fenced;
  assign credit.credit_return = credit_return;

  for (genvar in = 0; in < NumPorts; in++) begin : g_in
    for (genvar out = 0; out < NumPorts; out++) begin : g_out
      assign sched.voq_len[in][out] = voq_len[(in*NumPorts+out)*LenWidth+:LenWidth];
      assign sched.voq_key[in][out] = voq_key[(in*NumPorts+out)*KeyWidth+:KeyWidth];
    end
    assign sched.ext_cand[in] = ext_cand[in*NumPorts+:NumPorts];
    assign match_out[in*PortWidth+:PortWidth] = sched.match_out[in];
    assign commit_bitmap[in*NumPorts+:NumPorts] = sched.commit_bitmap[in];
    assign src[in*PortWidth+:PortWidth] = sched.src[in];
  end

  assign match_valid  = sched.match_valid;
  assign commit_valid = sched.commit_valid;
  assign src_valid    = sched.src_valid;

  mv_scheduler u_scheduler (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot.unit),
      .cfg   (cfg.unit),
      .sched (sched.sched),
      .credit(credit.sched)
  );

endmodule
