module mv_crossbar
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_sched_if.xbar sched,
    mv_xbar_if.xbar xbar,
    mv_cell_stream_if.xbar cells
);

  // inputs are split into bundles: the first stage selects within a bundle,
  // the second stage selects the bundle
  localparam int LocalWidth = (PortWidth + 1) / 2;
  localparam int BundleSize = 1 << LocalWidth;
  localparam int Bundles = NumPorts / BundleSize;
  localparam int BundleWidth = PortWidth - LocalWidth;
  localparam phase_t FirstPhase = phase_t'((PhDequeue + 2) % SlotCycles);
  localparam phase_t LastPhase = phase_t'((PhDequeue + 1) % SlotCycles);

  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [BundleWidth-1:0] bundle_t;

  // committed sources, then the sources of the beats now arriving
  port_mask_t commit_valid_q;
  port_t commit_src_q[NumPorts];
  port_mask_t select_valid_q;
  port_t select_src_q[NumPorts];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid_q <= '0;
      select_valid_q <= '0;
      for (int out = 0; out < NumPorts; out++) begin
        commit_src_q[out] <= '0;
        select_src_q[out] <= '0;
      end
    end else begin
      if (slot.phase == phase_t'(PhCommit)) begin
        commit_valid_q <= sched.src_valid;
        commit_src_q   <= sched.src;
      end
      if (slot.phase == phase_t'(PhRead)) begin
        select_valid_q <= commit_valid_q;
        select_src_q   <= commit_src_q;
      end
    end
  end

  // first stage
  port_mask_t stage_valid_q;
  logic stage_first_q;
  logic stage_last_q;
  bundle_t stage_bundle_q[NumPorts];
  data_t stage_data_q[NumPorts][Bundles];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_first_q <= 1'b0;
      stage_last_q  <= 1'b0;
      for (int out = 0; out < NumPorts; out++) stage_bundle_q[out] <= '0;
    end else begin
      stage_first_q <= slot.phase == FirstPhase;
      stage_last_q  <= slot.phase == LastPhase;
      for (int out = 0; out < NumPorts; out++) begin
        stage_valid_q[out]  <= select_valid_q[out] && xbar.in_valid[select_src_q[out]];
        stage_bundle_q[out] <= select_src_q[out][PortWidth-1:LocalWidth];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int out = 0; out < NumPorts; out++) begin
      if (select_valid_q[out]) begin
        for (int bundle = 0; bundle < Bundles; bundle++) begin
          stage_data_q[out][bundle] <=
              xbar.in_data[bundle*BundleSize+int'(local_t'(select_src_q[out][LocalWidth-1:0]))];
        end
      end
    end
  end

  // second stage
  port_mask_t out_valid_q;
  port_mask_t out_first_q;
  port_mask_t out_last_q;
  data_t out_data_q[NumPorts];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      out_first_q <= '0;
      out_last_q  <= '0;
    end else begin
      out_valid_q <= stage_valid_q;
      out_first_q <= stage_valid_q & {NumPorts{stage_first_q}};
      out_last_q  <= stage_valid_q & {NumPorts{stage_last_q}};
    end
  end

  always_ff @(posedge clk) begin
    for (int out = 0; out < NumPorts; out++) begin
      if (stage_valid_q[out]) out_data_q[out] <= stage_data_q[out][stage_bundle_q[out]];
    end
  end

  assign cells.valid = out_valid_q;
  assign cells.first = out_first_q;
  assign cells.last  = out_last_q;
  assign cells.data  = out_data_q;

endmodule
