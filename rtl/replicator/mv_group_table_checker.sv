module mv_group_table_checker
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sweep_done,
    input port_mask_t lookup_req,
    input port_mask_t lookup_rsp_valid,
    input port_mask_t pending,
    input logic write_valid,
    input logic read_request,
    input logic read_valid
);

  // nothing reaches the table during the sweep
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> lookup_req == '0)
  else $error("group lookup during the sweep");

  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> !write_valid && !read_request)
  else $error("group register access during the sweep");

  // one lookup in flight per lane, answered in time
  for (genvar lane = 0; lane < NumPorts; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) lookup_req[lane] |-> !pending[lane])
    else $error("group lookup on lane %0d while one is waiting", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_req[lane] |-> ##[1:GroupLookupMaxLatency] lookup_rsp_valid[lane])
    else $error("group lookup on lane %0d not answered in time", lane);

  end

  // register reads
  assert property (@(posedge clk) disable iff (!rst_n) read_request |=> read_valid)
  else $error("group register read not answered");

endmodule

bind mv_group_table mv_group_table_checker u_group_table_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sweep_done      (group_cfg.sweep_done),
    .lookup_req      (lookup.req),
    .lookup_rsp_valid(lookup.rsp_valid),
    .pending         (pending_q),
    .write_valid     (group_cfg.wr_valid),
    .read_request    (group_cfg.rd_req),
    .read_valid      (group_cfg.rd_valid)
);
