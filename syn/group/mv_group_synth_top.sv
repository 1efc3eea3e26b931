module mv_group_synth_top
  import mv_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  port_mask_t                           lookup_req,
    input  logic       [NumPorts*GroupWidth-1:0] lookup_group,
    output port_mask_t                           lookup_rsp_valid,
    output logic       [  NumPorts*NumPorts-1:0] lookup_rsp_bitmap,
    input  logic                                 cfg_wr_valid,
    input  group_t                               cfg_wr_group,
    input  port_mask_t                           cfg_wr_bitmap,
    input  logic                                 cfg_rd_req,
    input  group_t                               cfg_rd_group,
    output logic                                 cfg_rd_valid,
    output port_mask_t                           cfg_rd_bitmap,
    output logic                                 sweep_done
);

  mv_group_lookup_if lookup ();
  mv_group_cfg_if group_cfg ();

  // flat vectors for the timing scripts
  assign lookup.req = lookup_req;
  assign lookup_rsp_valid = lookup.rsp_valid;

  for (genvar lane = 0; lane < NumPorts; lane++) begin : g_lane
    assign lookup.group[lane] = lookup_group[lane*GroupWidth+:GroupWidth];
    assign lookup_rsp_bitmap[lane*NumPorts+:NumPorts] = lookup.rsp_bitmap[lane];
  end

  assign group_cfg.wr_valid = cfg_wr_valid;
  assign group_cfg.wr_group = cfg_wr_group;
  assign group_cfg.wr_bitmap = cfg_wr_bitmap;
  assign group_cfg.rd_req = cfg_rd_req;
  assign group_cfg.rd_group = cfg_rd_group;
  assign cfg_rd_valid = group_cfg.rd_valid;
  assign cfg_rd_bitmap = group_cfg.rd_bitmap;
  assign sweep_done = group_cfg.sweep_done;

  mv_group_table u_group_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .lookup   (lookup.store),
      .group_cfg(group_cfg.store)
  );

endmodule
