module mv_csr
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    mv_cfg_if.csr cfg,
    mv_group_cfg_if.csr group_cfg,
    mv_err_if.csr err,
    mv_stats_if.csr stats,
    mv_flush_if.csr flush,
    output logic irq
);

  localparam int FieldWidth = 12;
  localparam int InputSbeWidth = $clog2(NumMems * (2 ** SbeCountWidth - 1) + 1);
  localparam int SbeSumWidth = $clog2(NumPorts * (2 ** InputSbeWidth - 1) + 1);
  localparam int StatSetWidth = 4;
  localparam int StatSets = 9;
  localparam int StatCorrected = 6;
  localparam int StatUncorrectable = 7;
  localparam int StatPortWidth = 5;
  localparam int StatSubWidth = 3;
  localparam int StatHighWidth = CounterWidth - 32;
  localparam int MaxLen = 2 ** LenWidth - 1;

  typedef logic [11:0] addr_t;
  typedef logic [FieldWidth-1:0] field_t;

  // register map
  localparam addr_t AddrId = 12'h000;
  localparam addr_t AddrBuild = 12'h004;
  localparam addr_t AddrBuild2 = 12'h008;
  localparam addr_t AddrCtrl = 12'h010;
  localparam addr_t AddrStatus = 12'h014;
  localparam addr_t AddrIntStatus = 12'h018;
  localparam addr_t AddrIntEnable = 12'h01C;
  localparam addr_t AddrOutEnable = 12'h020;
  localparam addr_t AddrClassTier = 12'h024;
  localparam addr_t AddrLossless = 12'h028;
  localparam addr_t AddrRateCfg = 12'h02C;
  localparam addr_t AddrAgeLimit = 12'h030;
  localparam addr_t AddrXonHyst = 12'h034;
  localparam addr_t AddrAlpha = 12'h038;
  localparam addr_t AddrReservedMin = 12'h040;
  localparam addr_t AddrDrrQuantum = 12'h060;
  localparam addr_t AddrGroupIndex = 12'h080;
  localparam addr_t AddrGroupData = 12'h084;
  localparam addr_t AddrHeadroom = 12'h0A0;
  localparam addr_t AddrOutActive = 12'h0C0;
  localparam addr_t AddrFlushBusy = 12'h0C4;
  localparam addr_t AddrStatSelect = 12'h0D0;
  localparam addr_t AddrStatLow = 12'h0D4;
  localparam addr_t AddrStatHigh = 12'h0D8;
  localparam addr_t AddrMarkEnable = 12'h0E0;
  localparam addr_t AddrEgressMark = 12'h0E4;
  localparam addr_t AddrFenced = 12'h090;
  localparam addr_t AddrEccFirst = 12'h094;
  localparam addr_t AddrEccCorrected = 12'h098;
  localparam addr_t AddrErrInject = 12'h09C;
  localparam addr_t AddrBufUsed = 12'h100;
  localparam addr_t AddrMarkCfg = 12'h180;

  localparam logic [31:0] IdValue = 32'h4D56_5130;
  localparam logic [31:0] BuildValue = {16'(CellsPerInput), 8'(SlotCycles), 8'(NumPorts)};
  localparam logic [31:0] Build2Value = {4'd0, 4'(NumEngines), 8'(EgressCells), 16'(NumGroups)};

  // reset values of the shadowed fields
  localparam logic [RateShiftWidth-1:0] RateShiftReset = 12;
  localparam logic [CeilingWidth-1:0] CeilingReset = 8;
  localparam logic [RateWidth-1:0] RateFloorReset = 16'h0040;
  localparam logic [AgeWidth-1:0] AgeLimitReset = 512;
  localparam field_t ReservedMinReset = field_t'(CellsPerInput / 64);
  localparam logic [QuantumWidth-1:0] QuantumReset = 256;
  localparam field_t XonHystReset = 8;
  localparam alpha_t AlphaReset = alpha_t'(AlphaBias);
  localparam field_t HeadroomReset = field_t'(CellsPerInput / 64);
  localparam field_t MarkMinReset = 16;
  localparam logic [MarkSpanWidth-1:0] MarkSpanReset = 4;
  localparam logic [MarkPexpWidth-1:0] MarkPexpReset = 0;

  // MARK_CFG fields
  localparam int MarkSpanLsb = 16;
  localparam int MarkPexpLsb = 24;

  // control bits
  localparam int CtrlApply = 0;
  localparam int CtrlStatClear = 1;

  typedef enum logic [2:0] {
    StIdle,
    StGroupWait,
    StGroupRead,
    StStatRead,
    StDone
  } state_e;

  function automatic logic [NumClasses-1:0][TierWidth-1:0] tier_reset();
    logic [NumClasses-1:0][TierWidth-1:0] tiers;
    for (int c = 0; c < NumClasses; c++) tiers[c] = tier_t'(c);
    return tiers;
  endfunction

  // reserved minimums above the buffer size are clipped, with the same admission outcome
  function automatic len_t clip_len(input field_t value);
    return (32'(value) > MaxLen) ? len_t'(MaxLen) : len_t'(value);
  endfunction

  function automatic logic [MarkSpanWidth-1:0] clip_span(input logic [MarkSpanWidth-1:0] value);
    return (32'(value) > MarkSpanMax) ? MarkSpanWidth'(MarkSpanMax) : value;
  endfunction

  // shadow set
  port_mask_t out_enable_q;
  logic [NumClasses-1:0][TierWidth-1:0] class_tier_q;
  logic [NumClasses-1:0] lossless_q;
  logic [RateShiftWidth-1:0] rate_shift_q;
  logic [CeilingWidth-1:0] length_ceiling_q;
  logic [RateWidth-1:0] rate_floor_q;
  logic [AgeWidth-1:0] age_limit_q;
  field_t reserved_min_q[NumClasses];
  logic [QuantumWidth-1:0] drr_quantum_q[NumClasses];
  logic [NumClasses-1:0][AlphaWidth-1:0] alpha_q;
  field_t headroom_q[NumClasses];
  field_t xon_hysteresis_q;
  logic [NumClasses-1:0] mark_enable_q;
  logic [EgressMarkWidth-1:0] egress_mark_q;
  field_t mark_min_q[NumClasses];
  logic [MarkSpanWidth-1:0] mark_span_q[NumClasses];
  logic [MarkPexpWidth-1:0] mark_pexp_q[NumClasses];
  cfg_t shadow;
  cfg_t active_q;

  always_comb begin
    shadow.out_enable = out_enable_q;
    shadow.class_tier = class_tier_q;
    shadow.lossless = lossless_q;
    shadow.rate_shift = rate_shift_q;
    shadow.length_ceiling = length_ceiling_q;
    shadow.rate_floor = rate_floor_q;
    shadow.age_limit = age_limit_q;
    shadow.alpha = alpha_q;
    shadow.xon_hysteresis = clip_len(xon_hysteresis_q);
    shadow.mark_enable = mark_enable_q;
    shadow.egress_mark = egress_mark_q;
    for (int c = 0; c < NumClasses; c++) begin
      shadow.reserved_min[c] = clip_len(reserved_min_q[c]);
      shadow.drr_quantum[c] = drr_quantum_q[c];
      shadow.headroom[c] = clip_len(headroom_q[c]);
      shadow.mark_min[c] = clip_len(mark_min_q[c]);
      shadow.mark_span[c] = clip_span(mark_span_q[c]);
      shadow.mark_pexp[c] = mark_pexp_q[c];
    end
  end

  // other register state
  state_e state_q;
  logic [31:0] prdata_q;
  logic pslverr_q;
  logic apply_pending_q;
  logic [IntBits-1:0] int_status_q;
  logic [IntBits-1:0] int_enable_q;
  logic irq_q;
  logic [StatSetWidth-1:0] stat_set_q;
  logic [StatPortWidth-1:0] stat_port_q;
  logic [StatSubWidth-1:0] stat_sub_q;
  logic [StatHighWidth-1:0] stat_high_q;
  logic stat_req_q;
  logic stat_clear_q;
  logic stat_clear_busy;
  logic stat_sweep_busy;
  logic stat_valid;
  logic [CounterWidth-1:0] stat_data;
  logic [11:0] group_index_q;
  logic group_wr_valid_q;
  port_mask_t group_wr_bitmap_q;
  logic group_rd_req_q;
  port_mask_t fenced_q;
  logic ecc_first_valid_q;
  mem_id_t ecc_first_mem_q;
  port_t ecc_first_input_q;
  ptr_t ecc_first_addr_q;
  logic [31:0] ecc_corrected_q;
  logic inject_valid_q;
  port_t inject_input_q;
  mem_id_t inject_mem_q;
  logic inject_double_q;

  // decode
  addr_t addr;
  logic [31:0] read_data;
  logic mapped;
  logic read_only;
  logic group_data;
  logic access;
  logic write;
  logic refused;
  logic stat_low;
  logic stat_selected;
  logic lossless_unreserved;
  logic reserve_write;
  logic [NumClasses-1:0] lossless_after;
  logic [NumClasses-1:0] unreserved_after;

  assign addr = paddr;
  assign access = psel && penable && (state_q == StIdle);
  assign group_data = (addr == AddrGroupData);
  assign stat_low = (addr == AddrStatLow);

  // sets 6 and 7 have one counter per memory
  assign stat_selected = (32'(stat_set_q) < StatSets) && (32'(stat_port_q) < NumPorts) &&
      ((32'(stat_set_q) != StatCorrected && 32'(stat_set_q) != StatUncorrectable) ||
       (32'(stat_sub_q) < NumMems));

  always_comb begin
    lossless_unreserved = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (lossless_q[c] && reserved_min_q[c] == '0) lossless_unreserved = 1'b1;
    end
  end

  // shadow marks as this write would leave them
  always_comb begin
    reserve_write  = 1'b0;
    lossless_after = (addr == AddrLossless) ? pwdata[NumClasses-1:0] : lossless_q;
    for (int c = 0; c < NumClasses; c++) begin
      unreserved_after[c] = reserved_min_q[c] == '0;
      if (addr == AddrReservedMin + addr_t'(4 * c)) begin
        reserve_write = 1'b1;
        unreserved_after[c] = pwdata[FieldWidth-1:0] == '0;
      end
    end
  end

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    unique case (addr)
      AddrId: begin
        read_data = IdValue;
        read_only = 1'b1;
      end
      AddrBuild: begin
        read_data = BuildValue;
        read_only = 1'b1;
      end
      AddrBuild2: begin
        read_data = Build2Value;
        read_only = 1'b1;
      end
      AddrCtrl: read_data = 32'({stat_clear_busy, apply_pending_q});
      AddrStatus: begin
        read_data = 32'({
          stat_clear_busy, flush.flushing != '0, apply_pending_q, group_cfg.sweep_done
        });
        read_only = 1'b1;
      end
      AddrIntStatus: read_data = 32'(int_status_q);
      AddrIntEnable: read_data = 32'(int_enable_q);
      AddrOutEnable: read_data = 32'(out_enable_q);
      AddrClassTier: read_data = 32'(class_tier_q);
      AddrLossless: read_data = 32'(lossless_q);
      AddrRateCfg: read_data = {rate_floor_q, 7'd0, length_ceiling_q, rate_shift_q};
      AddrAgeLimit: read_data = 32'(age_limit_q);
      AddrXonHyst: read_data = 32'(xon_hysteresis_q);
      AddrAlpha: read_data = 32'(alpha_q);
      AddrMarkEnable: read_data = 32'(mark_enable_q);
      AddrEgressMark: read_data = 32'(egress_mark_q);
      AddrStatSelect: read_data = 32'({stat_sub_q, 3'd0, stat_port_q, 4'd0, stat_set_q});
      AddrStatLow: read_only = 1'b1;
      AddrStatHigh: begin
        read_data = 32'(stat_high_q);
        read_only = 1'b1;
      end
      AddrOutActive: begin
        read_data = 32'(cfg.out_active);
        read_only = 1'b1;
      end
      AddrFlushBusy: begin
        read_data = 32'(flush.flushing);
        read_only = 1'b1;
      end
      AddrGroupIndex: read_data = 32'(group_index_q);
      AddrGroupData: ;
      AddrFenced: begin
        read_data = 32'(fenced_q);
        read_only = 1'b1;
      end
      AddrEccFirst: begin
        read_data[31] = ecc_first_valid_q;
        read_data[29:28] = ecc_first_mem_q;
        read_data[24:20] = 5'(ecc_first_input_q);
        read_data[15:0] = 16'(ecc_first_addr_q);
        read_only = 1'b1;
      end
      AddrEccCorrected: begin
        read_data = ecc_corrected_q;
        read_only = 1'b1;
      end
      AddrErrInject: ;
      default: begin
        mapped = 1'b0;
        for (int c = 0; c < NumClasses; c++) begin
          if (addr == AddrReservedMin + addr_t'(4 * c)) begin
            read_data = 32'(reserved_min_q[c]);
            mapped = 1'b1;
          end
          if (addr == AddrDrrQuantum + addr_t'(4 * c)) begin
            read_data = 32'(drr_quantum_q[c]);
            mapped = 1'b1;
          end
          if (addr == AddrHeadroom + addr_t'(4 * c)) begin
            read_data = 32'(headroom_q[c]);
            mapped = 1'b1;
          end
          if (addr == AddrMarkCfg + addr_t'(4 * c)) begin
            read_data[FieldWidth-1:0] = mark_min_q[c];
            read_data[MarkSpanLsb+:MarkSpanWidth] = mark_span_q[c];
            read_data[MarkPexpLsb+:MarkPexpWidth] = mark_pexp_q[c];
            mapped = 1'b1;
          end
        end
        for (int i = 0; i < NumPorts; i++) begin
          if (addr == AddrBufUsed + addr_t'(4 * i)) begin
            read_data = 32'(stats.buf_used[i]);
            mapped = 1'b1;
            read_only = 1'b1;
          end
        end
      end
    endcase
  end

  // A zero quantum, or an apply while a lossless class has no reserved minimum,
  // is refused whole. While an apply waits for its slot start, a LOSSLESS or
  // RESERVED_MIN write that would break the same rule is refused too, because
  // the copy takes the shadows as they stand at that slot start.
  always_comb begin
    refused = 1'b0;
    if (addr == AddrCtrl && pwdata[CtrlApply] && lossless_unreserved) refused = 1'b1;
    if (apply_pending_q && (addr == AddrLossless || reserve_write) &&
        (lossless_after & unreserved_after) != '0)
      refused = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      if (addr == AddrDrrQuantum + addr_t'(4 * c) && pwdata[QuantumWidth-1:0] == '0) refused = 1'b1;
    end
  end

  assign write = access && pwrite && mapped && !read_only && !refused;

  // transfer sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StIdle;
      prdata_q <= '0;
      pslverr_q <= 1'b0;
      group_wr_valid_q <= 1'b0;
      group_wr_bitmap_q <= '0;
      group_rd_req_q <= 1'b0;
      stat_req_q <= 1'b0;
      stat_high_q <= '0;
    end else begin
      group_wr_valid_q <= 1'b0;
      group_rd_req_q <= 1'b0;
      stat_req_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (access) begin
            prdata_q  <= pwrite ? '0 : read_data;
            pslverr_q <= !mapped || (pwrite && (read_only || refused));
            if (stat_low && !pwrite) begin
              if (stat_selected) begin
                stat_req_q <= 1'b1;
                state_q <= StStatRead;
              end else begin
                stat_high_q <= '0;
                state_q <= StDone;
              end
            end else if (!group_data) begin
              state_q <= StDone;
            end else if (!group_cfg.sweep_done) begin
              state_q <= StGroupWait;
            end else if (pwrite) begin
              group_wr_valid_q <= 1'b1;
              group_wr_bitmap_q <= pwdata[NumPorts-1:0];
              state_q <= StDone;
            end else begin
              group_rd_req_q <= 1'b1;
              state_q <= StGroupRead;
            end
          end
        end
        StGroupWait: begin
          if (group_cfg.sweep_done) begin
            if (pwrite) begin
              group_wr_valid_q <= 1'b1;
              group_wr_bitmap_q <= pwdata[NumPorts-1:0];
              state_q <= StDone;
            end else begin
              group_rd_req_q <= 1'b1;
              state_q <= StGroupRead;
            end
          end
        end
        StGroupRead: begin
          if (group_cfg.rd_valid) begin
            prdata_q <= 32'(group_cfg.rd_bitmap);
            state_q  <= StDone;
          end
        end
        StStatRead: begin
          if (stat_valid) begin
            prdata_q <= stat_data[31:0];
            stat_high_q <= stat_data[CounterWidth-1:32];
            state_q <= StDone;
          end
        end
        StDone:  state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  assign pready = rst_n && (state_q == StDone);
  assign pslverr = pready && pslverr_q;
  assign prdata = prdata_q;

  assign group_cfg.wr_valid = group_wr_valid_q;
  assign group_cfg.wr_group = group_index_q[GroupWidth-1:0];
  assign group_cfg.wr_bitmap = group_wr_bitmap_q;
  assign group_cfg.rd_req = group_rd_req_q;
  assign group_cfg.rd_group = group_index_q[GroupWidth-1:0];

  // shadow writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_enable_q <= '1;
      class_tier_q <= tier_reset();
      lossless_q <= '0;
      rate_shift_q <= RateShiftReset;
      length_ceiling_q <= CeilingReset;
      rate_floor_q <= RateFloorReset;
      age_limit_q <= AgeLimitReset;
      alpha_q <= {NumClasses{AlphaReset}};
      xon_hysteresis_q <= XonHystReset;
      mark_enable_q <= '0;
      egress_mark_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        reserved_min_q[c] <= ReservedMinReset;
        drr_quantum_q[c] <= QuantumReset;
        headroom_q[c] <= HeadroomReset;
        mark_min_q[c] <= MarkMinReset;
        mark_span_q[c] <= MarkSpanReset;
        mark_pexp_q[c] <= MarkPexpReset;
      end
      int_enable_q <= '0;
      group_index_q <= '0;
      stat_set_q <= '0;
      stat_port_q <= '0;
      stat_sub_q <= '0;
    end else if (write) begin
      unique case (addr)
        AddrOutEnable:  out_enable_q <= pwdata[NumPorts-1:0];
        AddrClassTier:  class_tier_q <= pwdata[NumClasses*TierWidth-1:0];
        AddrLossless:   lossless_q <= pwdata[NumClasses-1:0];
        AddrRateCfg: begin
          rate_shift_q <= pwdata[RateShiftWidth-1:0];
          length_ceiling_q <= pwdata[RateShiftWidth+:CeilingWidth];
          rate_floor_q <= pwdata[31:16];
        end
        AddrAgeLimit:   age_limit_q <= pwdata[AgeWidth-1:0];
        AddrXonHyst:    xon_hysteresis_q <= pwdata[FieldWidth-1:0];
        AddrAlpha:      alpha_q <= pwdata[NumClasses*AlphaWidth-1:0];
        AddrMarkEnable: mark_enable_q <= pwdata[NumClasses-1:0];
        AddrEgressMark: egress_mark_q <= pwdata[EgressMarkWidth-1:0];
        AddrIntEnable:  int_enable_q <= pwdata[IntBits-1:0];
        AddrGroupIndex: group_index_q <= pwdata[11:0];
        AddrStatSelect: begin
          stat_set_q  <= pwdata[StatSetWidth-1:0];
          stat_port_q <= pwdata[8+:StatPortWidth];
          stat_sub_q  <= pwdata[16+:StatSubWidth];
        end
        default: begin
          for (int c = 0; c < NumClasses; c++) begin
            if (addr == AddrReservedMin + addr_t'(4 * c))
              reserved_min_q[c] <= pwdata[FieldWidth-1:0];
            if (addr == AddrDrrQuantum + addr_t'(4 * c))
              drr_quantum_q[c] <= pwdata[QuantumWidth-1:0];
            if (addr == AddrHeadroom + addr_t'(4 * c)) headroom_q[c] <= pwdata[FieldWidth-1:0];
            if (addr == AddrMarkCfg + addr_t'(4 * c)) begin
              mark_min_q[c]  <= pwdata[FieldWidth-1:0];
              mark_span_q[c] <= pwdata[MarkSpanLsb+:MarkSpanWidth];
              mark_pexp_q[c] <= pwdata[MarkPexpLsb+:MarkPexpWidth];
            end
          end
        end
      endcase
    end
  end

  // apply lands on the edge into phase 0, so a whole slot sees one set
  logic slot_ending;

  assign slot_ending = (slot.phase == phase_t'(SlotCycles - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_pending_q <= 1'b0;
      active_q.out_enable <= '1;
      active_q.class_tier <= tier_reset();
      active_q.lossless <= '0;
      active_q.rate_shift <= RateShiftReset;
      active_q.length_ceiling <= CeilingReset;
      active_q.rate_floor <= RateFloorReset;
      active_q.age_limit <= AgeLimitReset;
      active_q.alpha <= {NumClasses{AlphaReset}};
      active_q.xon_hysteresis <= clip_len(XonHystReset);
      active_q.mark_enable <= '0;
      active_q.egress_mark <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        active_q.reserved_min[c] <= clip_len(ReservedMinReset);
        active_q.drr_quantum[c] <= QuantumReset;
        active_q.headroom[c] <= clip_len(HeadroomReset);
        active_q.mark_min[c] <= clip_len(MarkMinReset);
        active_q.mark_span[c] <= clip_span(MarkSpanReset);
        active_q.mark_pexp[c] <= MarkPexpReset;
      end
    end else begin
      if (apply_pending_q && slot_ending) begin
        active_q <= shadow;
        apply_pending_q <= 1'b0;
      end else if (write && addr == AddrCtrl && pwdata[CtrlApply]) begin
        apply_pending_q <= 1'b1;
      end
    end
  end

  assign cfg.active = active_q;

  // corrected words, summed per input and then over inputs in two register stages
  logic [InputSbeWidth-1:0] input_sbe_q[NumPorts];
  logic [SbeSumWidth-1:0] sbe_total_q;
  logic [SbeSumWidth-1:0] sbe_total;
  logic [32:0] corrected_sum;
  logic sbe_any;

  always_comb begin
    sbe_any = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int m = 0; m < NumMems; m++) sbe_any = sbe_any || (err.sbe_count[i][m] != '0);
    end
    sbe_total = '0;
    for (int i = 0; i < NumPorts; i++) sbe_total = sbe_total + SbeSumWidth'(input_sbe_q[i]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumPorts; i++) input_sbe_q[i] <= '0;
      sbe_total_q <= '0;
    end else begin
      for (int i = 0; i < NumPorts; i++) begin
        logic [InputSbeWidth-1:0] input_sum;
        input_sum = '0;
        for (int m = 0; m < NumMems; m++)
        input_sum = input_sum + InputSbeWidth'(err.sbe_count[i][m]);
        input_sbe_q[i] <= input_sum;
      end
      sbe_total_q <= sbe_total;
    end
  end

  assign corrected_sum = {1'b0, ecc_corrected_q} + 33'(sbe_total_q);

  // error records

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced_q <= '0;
      ecc_first_valid_q <= 1'b0;
      ecc_first_mem_q <= '0;
      ecc_first_input_q <= '0;
      ecc_first_addr_q <= '0;
      ecc_corrected_q <= '0;
    end else begin
      fenced_q <= fenced_q | err.dbe;
      if (!ecc_first_valid_q && (err.dbe != '0)) begin
        ecc_first_valid_q <= 1'b1;
        for (int i = NumPorts - 1; i >= 0; i--) begin
          if (err.dbe[i]) begin
            ecc_first_mem_q   <= err.dbe_mem[i];
            ecc_first_input_q <= port_t'(i);
            ecc_first_addr_q  <= err.dbe_addr[i];
          end
        end
      end
      ecc_corrected_q <= corrected_sum[32] ? '1 : corrected_sum[31:0];
    end
  end

  // interrupt, an event beats a clear in the same cycle
  logic [IntBits-1:0] int_clear;
  logic [IntBits-1:0] int_event;
  logic [IntBits-1:0] int_status_next;
  logic [IntBits-1:0] int_enable_next;

  assign int_clear = (write && addr == AddrIntStatus) ? pwdata[IntBits-1:0] : '0;

  always_comb begin
    int_event = '0;
    int_event[IntUncorrectable] = err.dbe != '0;
    int_event[IntCorrected] = sbe_any;
    int_event[IntMalformed] = stats.malformed != '0;
    int_event[IntLosslessDrop] = stats.lossless_drop != '0;
    int_event[IntFlushDone] = flush.done != '0;
  end

  assign int_status_next = (int_status_q & ~int_clear) | int_event;
  assign int_enable_next = (write && addr == AddrIntEnable) ? pwdata[IntBits-1:0] : int_enable_q;

  // irq leaves a register so that the reset reaches the pin through a flop only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      int_status_q <= int_status_next;
      irq_q <= (int_status_next & int_enable_next) != '0;
    end
  end

  assign irq = irq_q;

  // error injection, an input number beyond the port count is ignored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_valid_q <= 1'b0;
      inject_input_q <= '0;
      inject_mem_q <= '0;
      inject_double_q <= 1'b0;
    end else begin
      inject_valid_q <= write && (addr == AddrErrInject) && (32'(pwdata[20:16]) < NumPorts);
      if (write && addr == AddrErrInject) begin
        inject_input_q <= port_t'(pwdata[20:16]);
        inject_mem_q <= pwdata[9:8];
        inject_double_q <= pwdata[0];
      end
    end
  end

  assign err.inject_valid = inject_valid_q;
  assign err.inject_input = inject_input_q;
  assign err.inject_mem = inject_mem_q;
  assign err.inject_double = inject_double_q;

  // statistics counters
  always_ff @(posedge clk) begin
    if (!rst_n) stat_clear_q <= 1'b0;
    else stat_clear_q <= write && addr == AddrCtrl && pwdata[CtrlStatClear];
  end

  assign stat_clear_busy = stat_clear_q || stat_sweep_busy;

  mv_stats u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .stats     (stats),
      .sbe_count (err.sbe_count),
      .dbe_mask  (err.dbe_mask),
      .clear_req (stat_clear_q),
      .clear_busy(stat_sweep_busy),
      .read_req  (stat_req_q),
      .read_set  (stat_set_q),
      .read_port (port_t'(stat_port_q)),
      .read_sub  (stat_sub_q),
      .read_valid(stat_valid),
      .read_data (stat_data)
  );

endmodule
