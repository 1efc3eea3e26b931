module mv_egress
  import mv_pkg::*;
#(
    parameter int Index = 0
) (
    input logic clk,
    input logic rst_n,
    mv_slot_if.unit slot,
    mv_cfg_if.unit cfg,
    mv_cell_stream_if.egress cells,
    mv_credit_if.egress credit,
    mv_stats_if.egress stats,
    mv_flush_if.egress flush,
    output logic tx_tvalid,
    input logic tx_tready,
    output data_t tx_tdata,
    output keep_t tx_tkeep,
    output logic tx_tlast
);

  localparam int SlotWidth = $clog2(EgressCells);
  localparam int CountWidth = $clog2(EgressCells + 1);
  localparam int AddrWidth = SlotWidth + BeatWidth;
  // a class can carry an unspent quantum in each of the eight tiers after tier changes
  localparam int DeficitWidth = QuantumWidth + 4;
  localparam int OutDepth = 3;
  localparam int OutLevelWidth = $clog2(OutDepth + 1);
  localparam int OutWidth = ClassWidth + 1 + DataWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PayloadLenWidth-1:0] payload_len_t;

  // arriving beats
  logic in_valid;
  logic in_first;
  logic in_last;
  data_t in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the class and the payload length matter here
  header_t in_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_valid  = cells.valid[Index];
  assign in_first  = cells.first[Index];
  assign in_last   = cells.last[Index];
  assign in_data   = cells.data[Index];
  assign in_header = header_t'(in_data[HeaderWidth-1:0]);

  // free cell slots, lowest free slot first
  logic [EgressCells-1:0] free_q;
  logic alloc;
  slot_t alloc_slot;
  logic release_valid;
  slot_t release_slot;

  always_comb begin
    alloc_slot = '0;
    for (int s = EgressCells - 1; s >= 0; s--) begin
      if (free_q[s]) alloc_slot = slot_t'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      if (alloc) free_q[alloc_slot] <= 1'b0;
      if (release_valid) free_q[release_slot] <= 1'b1;
    end
  end

  // cell being written
  slot_t wr_slot_q;
  beat_t wr_beat_q;
  class_t wr_class_q;
  payload_len_t wr_len_q;
  slot_t wr_slot;
  beat_t wr_beat;
  logic append;

  assign alloc   = in_valid && in_first;
  assign wr_slot = in_first ? alloc_slot : wr_slot_q;
  assign wr_beat = in_first ? '0 : wr_beat_q;
  assign append  = in_valid && in_last && !in_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_slot_q  <= '0;
      wr_beat_q  <= '0;
      wr_class_q <= '0;
      wr_len_q   <= '0;
    end else if (in_valid) begin
      wr_slot_q <= wr_slot;
      wr_beat_q <= wr_beat + beat_t'(1);
      if (in_first) begin
        wr_class_q <= in_header.cls;
        wr_len_q   <= in_header.payload_len;
      end
    end
  end

  // beat buffer
  logic rd_en;
  logic [AddrWidth-1:0] rd_addr;
  data_t rd_data;

  mv_ram_1r1w #(
      .Depth(EgressCells * SlotCycles),
      .Width(DataWidth)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr({wr_slot, wr_beat}),
      .wr_data(in_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // per-class cell order as linked lists of slots
  slot_t link_q[EgressCells];
  payload_len_t link_len_q[EgressCells];
  slot_t head_q[NumClasses];
  slot_t tail_q[NumClasses];
  count_t count_q[NumClasses];
  payload_len_t head_len_q[NumClasses];
  logic pick_valid;
  class_t pick_class;
  slot_t pick_slot;
  logic [NumClasses-1:0] waiting;
  logic [NumClasses-1:0] single;
  logic [NumClasses-1:0][PayloadLenWidth-1:0] head_len;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      waiting[c]  = (count_q[c] != '0);
      single[c]   = (count_q[c] == count_t'(1)) && !(append && wr_class_q == class_t'(c));
      head_len[c] = head_len_q[c];
    end
  end

  assign pick_slot = head_q[pick_class];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < EgressCells; s++) begin
        link_q[s] <= '0;
        link_len_q[s] <= '0;
      end
    end else if (append && waiting[wr_class_q]) begin
      link_q[tail_q[wr_class_q]] <= wr_slot_q;
      link_len_q[tail_q[wr_class_q]] <= wr_len_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) begin
        head_q[c] <= '0;
        tail_q[c] <= '0;
        count_q[c] <= '0;
        head_len_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        logic push;
        logic pop;
        push = append && (wr_class_q == class_t'(c));
        pop  = pick_valid && (pick_class == class_t'(c));
        count_q[c] <= count_q[c] + count_t'(push) - count_t'(pop);
        if (push) tail_q[c] <= wr_slot_q;
        if (pop && count_q[c] != count_t'(1)) begin
          head_q[c] <= link_q[head_q[c]];
          head_len_q[c] <= link_len_q[head_q[c]];
        end else if (push && (count_q[c] == '0 || pop)) begin
          head_q[c] <= wr_slot_q;
          head_len_q[c] <= wr_len_q;
        end
      end
    end
  end

  // transmit order
  logic next_free;

  mv_egress_drr #(
      .DeficitWidth(DeficitWidth)
  ) u_drr (
      .clk       (clk),
      .rst_n     (rst_n),
      .class_tier(cfg.active.class_tier),
      .quantum   (cfg.active.drr_quantum),
      .waiting   (waiting),
      .single    (single),
      .head_len  (head_len),
      .enable    (next_free),
      .pick_valid(pick_valid),
      .pick_class(pick_class)
  );

  // next cell and cell being read
  logic next_valid_q;
  slot_t next_slot_q;
  class_t next_class_q;
  logic cur_valid_q;
  slot_t cur_slot_q;
  class_t cur_class_q;
  beat_t rd_beat_q;
  logic rd_last;
  logic take_next;
  logic [OutLevelWidth-1:0] out_level;
  logic rd_pending_q;
  logic rd_last_q;
  class_t rd_class_q;

  assign rd_en = cur_valid_q && (32'(out_level) + 32'(rd_pending_q) < OutDepth);
  assign rd_addr = {cur_slot_q, rd_beat_q};
  assign rd_last = rd_en && (rd_beat_q == beat_t'(SlotCycles - 1));
  assign take_next = next_valid_q && (!cur_valid_q || rd_last);
  assign next_free = !next_valid_q || take_next;
  assign release_valid = rd_last;
  assign release_slot = cur_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_slot_q <= '0;
      next_class_q <= '0;
      cur_valid_q <= 1'b0;
      cur_slot_q <= '0;
      cur_class_q <= '0;
      rd_beat_q <= '0;
      rd_pending_q <= 1'b0;
      rd_last_q <= 1'b0;
      rd_class_q <= '0;
    end else begin
      if (pick_valid) begin
        next_valid_q <= 1'b1;
        next_slot_q  <= pick_slot;
        next_class_q <= pick_class;
      end else if (take_next) begin
        next_valid_q <= 1'b0;
      end

      if (take_next) begin
        cur_valid_q <= 1'b1;
        cur_slot_q  <= next_slot_q;
        cur_class_q <= next_class_q;
      end else if (rd_last) begin
        cur_valid_q <= 1'b0;
      end

      if (rd_en) rd_beat_q <= rd_beat_q + beat_t'(1);

      rd_pending_q <= rd_en;
      rd_last_q <= rd_last;
      rd_class_q <= cur_class_q;
    end
  end

  // output stage, deep enough to read at full rate without looking at tready
  logic out_push;
  logic [OutWidth-1:0] out_push_data;
  logic out_pop;
  logic [OutWidth-1:0] out_pop_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // reads are issued against the level, so the stage cannot overflow
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_empty;

  assign out_push = rd_pending_q;
  assign out_push_data = {rd_class_q, rd_last_q, rd_data};
  assign out_pop = tx_tvalid && tx_tready;

  mv_fifo #(
      .Depth(OutDepth),
      .Width(OutWidth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_push_data),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_pop_data),
      .empty    (out_empty),
      .level    (out_level)
  );

  assign tx_tvalid = rst_n && !out_empty;
  assign tx_tdata  = out_pop_data[DataWidth-1:0];
  assign tx_tlast  = out_pop_data[DataWidth];
  assign tx_tkeep  = '1;

  // credit and service report
  logic   sent_q;
  class_t sent_class_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
      sent_class_q <= '0;
    end else begin
      sent_q <= out_pop && tx_tlast;
      sent_class_q <= out_pop_data[DataWidth+1+:ClassWidth];
    end
  end

  assign credit.credit_return[Index] = sent_q;
  // FLUSH-STUB: the egress flush is not built yet
  assign flush.egress_busy[Index] = 1'b0;
  assign stats.discarded[Index] = 1'b0;
  assign stats.discard_class[Index] = '0;
  /* verilator lint_off UNUSEDSIGNAL */
  port_mask_t flushing_unused;
  assign flushing_unused = flush.flushing;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stats.served[Index] = sent_q;
  assign stats.out_class[Index] = sent_class_q;

endmodule
