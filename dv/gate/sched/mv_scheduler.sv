// stands in for the rtl scheduler so that the switch runs on its synthesized netlist
module mv_scheduler
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_sched_if.sched sched,
    mv_credit_if.sched credit
);

  logic [NumPorts*NumPorts*LenWidth-1:0] voq_len;
  logic [NumPorts*NumPorts*KeyWidth-1:0] voq_key;
  logic [NumPorts*NumPorts-1:0] ext_cand;
  logic [NumPorts*PortWidth-1:0] match_out;
  logic [NumPorts*NumPorts-1:0] commit_bitmap;
  logic [NumPorts*PortWidth-1:0] src;

  for (genvar in = 0; in < NumPorts; in++) begin : g_in
    for (genvar out = 0; out < NumPorts; out++) begin : g_out
      assign voq_len[(in*NumPorts+out)*LenWidth+:LenWidth] = sched.voq_len[in][out];
      assign voq_key[(in*NumPorts+out)*KeyWidth+:KeyWidth] = sched.voq_key[in][out];
    end
    assign ext_cand[in*NumPorts+:NumPorts] = sched.ext_cand[in];
    assign sched.match_out[in] = match_out[in*PortWidth+:PortWidth];
    assign sched.commit_bitmap[in] = commit_bitmap[in*NumPorts+:NumPorts];
    assign sched.src[in] = src[in*PortWidth+:PortWidth];
  end

  mv_sched_synth_top u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_start   (slot.slot_start),
      .phase        (slot.phase),
      .slot_count   (slot.slot_count),
      .out_enable   (cfg.out_active),
      .voq_len      (voq_len),
      .voq_key      (voq_key),
      .fenced       (sched.fenced),
      .ext_cand     (ext_cand),
      .credit_return(credit.credit_return),
      .match_valid  (sched.match_valid),
      .match_out    (match_out),
      .commit_valid (sched.commit_valid),
      .commit_bitmap(commit_bitmap),
      .src_valid    (sched.src_valid),
      .src          (src)
  );

endmodule
