module mv_xbar_slice
  import mv_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  phase_t     phase,
    input  logic       src_valid,
    input  port_t      src,
    input  port_mask_t in_valid,
    input  data_t      in_data  [NumPorts],
    input  port_mask_t in_mark,
    output logic       out_valid,
    output logic       out_first,
    output logic       out_last,
    output logic       out_mark,
    output data_t      out_data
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

  // committed source, then the source of the beats now arriving
  logic  commit_valid_q;
  port_t commit_src_q;
  logic  select_valid_q;
  port_t select_src_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid_q <= 1'b0;
      commit_src_q   <= '0;
      select_valid_q <= 1'b0;
      select_src_q   <= '0;
    end else begin
      if (phase == phase_t'(PhCommit)) begin
        commit_valid_q <= src_valid;
        commit_src_q   <= src;
      end
      if (phase == phase_t'(PhRead)) begin
        select_valid_q <= commit_valid_q;
        select_src_q   <= commit_src_q;
      end
    end
  end

  // first stage
  logic stage_valid_q;
  logic stage_first_q;
  logic stage_last_q;
  logic stage_mark_q;
  bundle_t stage_bundle_q;
  logic [Bundles-1:0][DataWidth-1:0] stage_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q  <= 1'b0;
      stage_first_q  <= 1'b0;
      stage_last_q   <= 1'b0;
      stage_mark_q   <= 1'b0;
      stage_bundle_q <= '0;
    end else begin
      stage_valid_q  <= select_valid_q && in_valid[select_src_q];
      stage_first_q  <= phase == FirstPhase;
      stage_last_q   <= phase == LastPhase;
      stage_mark_q   <= in_mark[select_src_q];
      stage_bundle_q <= select_src_q[PortWidth-1:LocalWidth];
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      for (int bundle = 0; bundle < Bundles; bundle++) begin
        stage_data_q[bundle] <= in_data[bundle*BundleSize+int'(local_t'(select_src_q[LocalWidth-1:0]))];
      end
    end
  end

  // second stage
  logic  out_valid_q;
  logic  out_first_q;
  logic  out_last_q;
  logic  out_mark_q;
  data_t out_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_mark_q  <= 1'b0;
    end else begin
      out_valid_q <= stage_valid_q;
      out_first_q <= stage_valid_q && stage_first_q;
      out_last_q  <= stage_valid_q && stage_last_q;
      out_mark_q  <= stage_valid_q && stage_first_q && stage_mark_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q) out_data_q <= stage_data_q[stage_bundle_q];
  end

  assign out_valid = out_valid_q;
  assign out_first = out_first_q;
  assign out_last  = out_last_q;
  assign out_mark  = out_mark_q;
  assign out_data  = out_data_q;

endmodule
