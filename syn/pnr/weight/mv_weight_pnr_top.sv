module mv_weight_pnr_top
  import mv_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           slot_start,
    input  phase_t                                         phase,
    input  slot_count_t                                    slot_count,
    input  cfg_t                                           cfg_active,
    input  port_mask_t                                     out_active,
    input  logic                                           arrival_valid,
    input  logic                                           arrival_dropped,
    input  class_t                                         arrival_class,
    input  port_mask_t                                     arrival_bitmap,
    input  logic        [NumPorts*NumClasses*LenWidth-1:0] class_len,
    input  logic        [         NumPorts*NumClasses-1:0] head_change,
    output logic        [NumPorts*NumClasses*KeyWidth-1:0] class_key,
    output logic        [           NumPorts*KeyWidth-1:0] voq_key
);

  localparam int Row = 0;

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_sched_if sched ();
  mv_arrival_if arrival ();
  mv_weight_if weight ();

  assign slot.slot_start = slot_start;
  assign slot.phase = phase;
  assign slot.slot_count = slot_count;
  assign cfg.active = cfg_active;
  assign cfg.out_active = out_active;

  assign arrival.valid = arrival_valid;
  assign arrival.dropped = arrival_dropped;
  assign arrival.cls = arrival_class;
  assign arrival.bitmap = arrival_bitmap;

  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
      localparam int Queue = out * NumClasses + cls;
      assign weight.class_len[out][cls] = class_len[Queue*LenWidth+:LenWidth];
      assign weight.head_change[out][cls] = head_change[Queue];
      assign class_key[Queue*KeyWidth+:KeyWidth] = weight.class_key[out][cls];
    end
    assign voq_key[out*KeyWidth+:KeyWidth] = sched.voq_key[Row][out];
  end

  mv_weight_gen #(
      .Index(Row)
  ) u_weight_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot.unit),
      .cfg    (cfg.unit),
      .arrival(arrival.weight),
      .weight (weight.weight),
      .sched  (sched.weight)
  );

endmodule
