s/^module mv_input_tile$/module mv_ingress_tile/
0,/^($/s//#(\n    parameter int Index = 0\n) (/
/^    input logic rst_n,$/a\
\
    // group table of the switch, inside the netlist of input 0\
    mv_group_lookup_if.store table_lookup,\
    mv_group_cfg_if.store table_cfg,
/^  mv_ingress #($/i\
  if (Index == 0) begin : g_netlist\
    mv_ingress_netlist u_netlist (\
        .clk             (clk),\
        .rst_n           (rst_n),\
        .slot            (slot.unit),\
        .cfg             (cfg.unit),\
        .rx_tvalid       (rx_tvalid),\
        .rx_tready       (rx_tready),\
        .rx_tdata        (rx_tdata),\
        .rx_tkeep        (rx_tkeep),\
        .rx_tlast        (rx_tlast),\
        .rx_tuser        (rx_tuser),\
        .alloc           (alloc.ingress),\
        .cbuf            (cbuf.ingress),\
        .voq_enq         (voq_enq.replicator),\
        .refcnt          (refcnt.replicator),\
        .arrival         (arrival.replicator),\
        .stats_ingress   (stats.ingress),\
        .stats_replicator(stats.replicator),\
        .table_lookup    (table_lookup),\
        .table_cfg       (table_cfg)\
    );\
\
    assign lookup.req = '0;\
    assign lookup.group = '{default: '0};\
  end else begin : g_rtl
/^  mv_ingress #($/,/^  );$/{
  /^  );$/a\
  end
}
/^  mv_replicator #($/i\
  if (Index != 0) begin : g_replicator
/^  mv_replicator #($/,/^  );$/{
  /^  );$/a\
  end
}
