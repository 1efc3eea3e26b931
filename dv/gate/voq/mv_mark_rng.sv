// stands in for the rtl generator of a tile, whose copy runs inside the queue
// manager netlist, so the numbers on this bundle are never read
module mv_mark_rng
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_mark_rand_if.rng mark_rand
);

  assign mark_rand.value = '{default: '0};

endmodule
