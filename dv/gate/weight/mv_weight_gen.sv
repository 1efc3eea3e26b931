// stands in for the rtl weight generator so that every input tile runs on its
// synthesized netlist, which was mapped for the tile's own row 0
module mv_weight_gen
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_arrival_if.weight arrival,
    mv_weight_if.weight weight,
    mv_sched_if.weight sched
);

  if (Index != 0) begin : g_index
    $error("the weight generator netlist serves row 0 of a tile only");
  end

  logic [NumPorts*NumClasses*LenWidth-1:0] class_len;
  logic [NumPorts*NumClasses-1:0] head_change;
  logic [NumPorts*NumClasses*KeyWidth-1:0] class_key;
  logic [NumPorts*KeyWidth-1:0] voq_key;

  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
      localparam int Queue = out * NumClasses + cls;
      assign class_len[Queue*LenWidth+:LenWidth] = weight.class_len[out][cls];
      assign head_change[Queue] = weight.head_change[out][cls];
      assign weight.class_key[out][cls] = class_key[Queue*KeyWidth+:KeyWidth];
    end
    assign sched.voq_key[Index][out] = voq_key[out*KeyWidth+:KeyWidth];
  end

  mv_weight_pnr_top u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot.slot_start),
      .phase          (slot.phase),
      .slot_count     (slot.slot_count),
      .cfg_active     (cfg.active),
      .out_active     (cfg.out_active),
      .arrival_valid  (arrival.valid),
      .arrival_dropped(arrival.dropped),
      .arrival_class  (arrival.cls),
      .arrival_bitmap (arrival.bitmap),
      .class_len      (class_len),
      .head_change    (head_change),
      .class_key      (class_key),
      .voq_key        (voq_key)
  );

endmodule
