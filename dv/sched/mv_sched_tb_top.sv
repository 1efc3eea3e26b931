module mv_sched_tb_top
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot timer
    output logic slot_start,
    output phase_t phase,
    output slot_count_t slot_count,

    // active configuration, out_enable split from the remaining fields
    input port_mask_t cfg_out_enable,
    input logic [$bits(cfg_t)-NumPorts-1:0] cfg_other,

    // tiles to scheduler, entry (i, j) at index i*NumPorts+j
    input logic [NumPorts*NumPorts*LenWidth-1:0] voq_len,
    input logic [NumPorts*NumPorts*KeyWidth-1:0] voq_key,
    input port_mask_t fenced,
    input logic [NumPorts*NumPorts-1:0] ext_cand,
    input port_mask_t credit_return,

    // scheduler results
    output port_mask_t match_valid,
    output logic [NumPorts*PortWidth-1:0] match_out,
    output port_mask_t commit_valid,
    output logic [NumPorts*NumPorts-1:0] commit_bitmap,
    output port_mask_t src_valid,
    output logic [NumPorts*PortWidth-1:0] src,

    // build constants for the harness
    output logic [15:0] build_ports,
    output logic [15:0] build_slot_cycles,
    output logic [15:0] build_engines,
    output logic [15:0] build_len_width,
    output logic [15:0] build_key_width,
    output logic [15:0] build_egress_cells,
    output logic [15:0] build_cfg_other_width,
    output logic [15:0] build_phase_snapshot
);

  mv_slot_if slot_bus ();
  mv_cfg_if cfg_bus ();
  mv_sched_if sched_bus ();
  mv_credit_if credit_bus ();

  mv_slot_timer u_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_bus)
  );

  mv_scheduler u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot_bus),
      .cfg(cfg_bus),
      .sched(sched_bus),
      .credit(credit_bus)
  );

  // slot
  assign slot_start = slot_bus.slot_start;
  assign phase = slot_bus.phase;
  assign slot_count = slot_bus.slot_count;

  // configuration and credits
  assign cfg_bus.active = {cfg_out_enable, cfg_other};
  assign cfg_bus.out_active = cfg_out_enable;
  assign credit_bus.credit_return = credit_return;
  assign sched_bus.fenced = fenced;

  // per-input and per-pair links
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    for (genvar j = 0; j < NumPorts; j++) begin : g_output
      assign sched_bus.voq_len[i][j] = voq_len[(i*NumPorts+j)*LenWidth+:LenWidth];
      assign sched_bus.voq_key[i][j] = voq_key[(i*NumPorts+j)*KeyWidth+:KeyWidth];
    end
    assign sched_bus.ext_cand[i] = ext_cand[i*NumPorts+:NumPorts];
    assign match_out[i*PortWidth+:PortWidth] = sched_bus.match_out[i];
    assign commit_bitmap[i*NumPorts+:NumPorts] = sched_bus.commit_bitmap[i];
    assign src[i*PortWidth+:PortWidth] = sched_bus.src[i];
  end

  assign match_valid = sched_bus.match_valid;
  assign commit_valid = sched_bus.commit_valid;
  assign src_valid = sched_bus.src_valid;

  // build constants
  assign build_ports = 16'(NumPorts);
  assign build_slot_cycles = 16'(SlotCycles);
  assign build_engines = 16'(CommitLatencySlots);
  assign build_len_width = 16'(LenWidth);
  assign build_key_width = 16'(KeyWidth);
  assign build_egress_cells = 16'(EgressCells);
  assign build_cfg_other_width = 16'($bits(cfg_t) - NumPorts);
  assign build_phase_snapshot = 16'(PhSnapshot);

endmodule
