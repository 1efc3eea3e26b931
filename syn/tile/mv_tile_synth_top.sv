module mv_tile_synth_top
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    slot_start,
    input  phase_t                                  phase,
    input  slot_count_t                             slot_count,
    input  cfg_t                                    cfg_active,
    input  logic                                    sweep_done,
    input  logic                                    rx_tvalid,
    output logic                                    rx_tready,
    input  data_t                                   rx_tdata,
    input  keep_t                                   rx_tkeep,
    input  logic                                    rx_tlast,
    input  logic                                    rx_tuser,
    output logic        [           NumClasses-1:0] xoff,
    output logic                                    lookup_req,
    output group_t                                  lookup_group,
    input  logic                                    lookup_rsp_valid,
    input  port_mask_t                              lookup_rsp_bitmap,
    input  logic                                    match_valid,
    input  port_t                                   match_out,
    input  logic                                    commit_valid,
    input  port_mask_t                              commit_bitmap,
    output logic        [    NumPorts*LenWidth-1:0] voq_len,
    output logic        [    NumPorts*KeyWidth-1:0] voq_key,
    output port_mask_t                              ext_cand,
    output logic                                    fenced,
    output logic                                    xbar_valid,
    output data_t                                   xbar_data,
    output logic        [NumMems*SbeCountWidth-1:0] err_sbe_count,
    output logic                                    err_dbe,
    output mem_id_t                                 err_dbe_mem,
    output ptr_t                                    err_dbe_addr,
    input  logic                                    inject_valid,
    input  port_t                                   inject_input,
    input  mem_id_t                                 inject_mem,
    input  logic                                    inject_double,
    output logic                                    stats_malformed,
    output logic                                    stats_accepted,
    output logic                                    stats_dropped,
    output class_t                                  stats_in_class,
    output len_t                                    stats_buf_used,
    output logic                                    stats_lossless_drop,
    output logic                                    stats_flushed,
    output class_t                                  stats_flush_class,
    output len_t                                    stats_flush_count,
    input  port_mask_t                              flushing,
    output port_mask_t                              tile_busy
);

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_group_lookup_if lookup ();
  mv_sched_if sched ();
  mv_xbar_if xbar ();
  mv_err_if err ();
  mv_stats_if stats ();
  mv_flush_if flush ();

  // flat ports to the tile's own row of each interface
  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign cfg.active = cfg_active;
  assign cfg.out_active = cfg_active.out_enable;

  assign lookup_req = lookup.req[Index];
  assign lookup_group = lookup.group[Index];
  assign lookup.rsp_valid[Index] = lookup_rsp_valid;
  assign lookup.rsp_bitmap[Index] = lookup_rsp_bitmap;

  assign sched.match_valid[Index] = match_valid;
  assign sched.match_out[Index] = match_out;
  assign sched.commit_valid[Index] = commit_valid;
  assign sched.commit_bitmap[Index] = commit_bitmap;
  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    assign voq_len[out*LenWidth+:LenWidth] = sched.voq_len[Index][out];
    assign voq_key[out*KeyWidth+:KeyWidth] = sched.voq_key[Index][out];
  end
  assign ext_cand = sched.ext_cand[Index];
  assign fenced = sched.fenced[Index];

  assign xbar_valid = xbar.in_valid[Index];
  assign xbar_data = xbar.in_data[Index];

  for (genvar mem = 0; mem < NumMems; mem++) begin : g_mem
    assign err_sbe_count[mem*SbeCountWidth+:SbeCountWidth] = err.sbe_count[Index][mem];
  end
  assign err_dbe = err.dbe[Index];
  assign err_dbe_mem = err.dbe_mem[Index];
  assign err_dbe_addr = err.dbe_addr[Index];
  assign err.inject_valid = inject_valid;
  assign err.inject_input = inject_input;
  assign err.inject_mem = inject_mem;
  assign err.inject_double = inject_double;

  assign stats_malformed = stats.malformed[Index];
  assign stats_accepted = stats.accepted[Index];
  assign stats_dropped = stats.dropped[Index];
  assign stats_in_class = stats.in_class[Index];
  assign stats_buf_used = stats.buf_used[Index];
  assign stats_lossless_drop = stats.lossless_drop[Index];
  assign stats_flushed = stats.flushed[Index];
  assign stats_flush_class = stats.flush_class[Index];
  assign stats_flush_count = stats.flush_count[Index];

  assign flush.flushing = flushing;
  assign tile_busy = flush.tile_busy[Index];

  mv_input_tile #(
      .Index(Index)
  ) u_tile (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot            (slot.unit),
      .cfg             (cfg.unit),
      .sweep_done      (sweep_done),
      .rx_tvalid       (rx_tvalid),
      .rx_tready       (rx_tready),
      .rx_tdata        (rx_tdata),
      .rx_tkeep        (rx_tkeep),
      .rx_tlast        (rx_tlast),
      .rx_tuser        (rx_tuser),
      .xoff            (xoff),
      .lookup          (lookup.ingress),
      .sched_voq       (sched.voq),
      .sched_weight    (sched.weight),
      .sched_admission (sched.admission),
      .xbar            (xbar.reader),
      .err             (err.admission),
      .flush           (flush.tile),
      .stats_ingress   (stats.ingress),
      .stats_replicator(stats.replicator),
      .stats_admission (stats.admission),
      .stats_voq       (stats.voq)
  );

endmodule
