module mv_group_table
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_group_lookup_if.store lookup,
    mv_group_cfg_if.store group_cfg
);

endmodule
