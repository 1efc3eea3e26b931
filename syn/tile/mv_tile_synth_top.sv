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
    output mem_mask_t                               err_dbe_mask,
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

  len_t voq_len_array[NumPorts];
  key_t voq_key_array[NumPorts];
  sbe_count_t sbe_count_array[NumMems];

  // flat vectors for the timing scripts
  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    assign voq_len[out*LenWidth+:LenWidth] = voq_len_array[out];
    assign voq_key[out*KeyWidth+:KeyWidth] = voq_key_array[out];
  end

  for (genvar mem = 0; mem < NumMems; mem++) begin : g_mem
    assign err_sbe_count[mem*SbeCountWidth+:SbeCountWidth] = sbe_count_array[mem];
  end

  // the switch decodes the injected input, so this tile stands for input Index
  mv_input_tile u_tile (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_start        (slot_start),
      .phase             (phase),
      .slot_count        (slot_count),
      .cfg_active        (cfg_active),
      .out_active        (cfg_active.out_enable),
      .sweep_done        (sweep_done),
      .rx_tvalid         (rx_tvalid),
      .rx_tready         (rx_tready),
      .rx_tdata          (rx_tdata),
      .rx_tkeep          (rx_tkeep),
      .rx_tlast          (rx_tlast),
      .rx_tuser          (rx_tuser),
      .xoff              (xoff),
      .lookup_req        (lookup_req),
      .lookup_group      (lookup_group),
      .lookup_rsp_valid  (lookup_rsp_valid),
      .lookup_rsp_bitmap (lookup_rsp_bitmap),
      .voq_len           (voq_len_array),
      .voq_key           (voq_key_array),
      .tile_fenced       (fenced),
      .match_valid       (match_valid),
      .match_out         (match_out),
      .ext_cand          (ext_cand),
      .commit_valid      (commit_valid),
      .commit_bitmap     (commit_bitmap),
      .xbar_valid        (xbar_valid),
      .xbar_data         (xbar_data),
      .sbe_count         (sbe_count_array),
      .dbe               (err_dbe),
      .dbe_mem           (err_dbe_mem),
      .dbe_mask          (err_dbe_mask),
      .dbe_addr          (err_dbe_addr),
      .inject_valid      (inject_valid && (inject_input == port_t'(Index))),
      .inject_mem        (inject_mem),
      .inject_double     (inject_double),
      .flushing          (flushing),
      .tile_busy         (tile_busy),
      .stat_malformed    (stats_malformed),
      .stat_accepted     (stats_accepted),
      .stat_dropped      (stats_dropped),
      .stat_in_class     (stats_in_class),
      .stat_flushed      (stats_flushed),
      .stat_flush_class  (stats_flush_class),
      .stat_flush_count  (stats_flush_count),
      .stat_buf_used     (stats_buf_used),
      .stat_lossless_drop(stats_lossless_drop)
  );

endmodule
