module mv_flush_ctrl
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.flush cfg,
    mv_flush_if.ctrl flush
);

  localparam int SettleWidth = $clog2(FlushSettleSlots + 1);

  typedef logic [SettleWidth-1:0] settle_t;

  port_mask_t busy_q;
  port_mask_t in_service_q;
  port_mask_t holding;
  port_mask_t idle_q;
  port_mask_t start;
  port_mask_t finish;
  port_mask_t done_q;
  settle_t settle_q[NumPorts];

  // an enable that returns during a flush is held off until the flush is done
  assign cfg.out_active = cfg.active.out_enable & ~busy_q;

  // a disable starts the flush in the cycle the output leaves service
  assign start = in_service_q & ~cfg.active.out_enable & ~busy_q;

  // copies still held anywhere, registered for timing
  always_comb begin
    holding = flush.egress_busy;
    for (int i = 0; i < NumPorts; i++) holding = holding | flush.tile_busy[i];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) idle_q <= '0;
    else idle_q <= ~holding;
  end

  // completion only at a slot start, so every unit sees the output return in the same slot
  always_comb begin
    for (int j = 0; j < NumPorts; j++) begin
      finish[j] = busy_q[j] && slot.slot_start && (settle_q[j] == '0) && idle_q[j] && !start[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      in_service_q <= '0;
      done_q <= '0;
      for (int j = 0; j < NumPorts; j++) settle_q[j] <= '0;
    end else begin
      busy_q <= (busy_q | start) & ~finish;
      in_service_q <= cfg.out_active;
      done_q <= finish;
      for (int j = 0; j < NumPorts; j++) begin
        // counted down at the next slot starts, so the fourth one after the start may finish
        if (start[j]) settle_q[j] <= settle_t'(FlushSettleSlots - 1);
        else if (slot.slot_start && settle_q[j] != '0) settle_q[j] <= settle_q[j] - 1'b1;
      end
    end
  end

  assign flush.flushing = busy_q;
  assign flush.done = done_q;

endmodule
