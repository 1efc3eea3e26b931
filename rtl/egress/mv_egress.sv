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
  localparam int OutIndexWidth = $clog2(OutDepth);
  localparam int OutLevelWidth = $clog2(OutDepth + 1);
  localparam int ThresholdWidth = (CountWidth > EgressMarkWidth) ? CountWidth : EgressMarkWidth;
  localparam int NumTiers = 2 ** TierWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [EgressCells-1:0] slot_mask_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PayloadLenWidth-1:0] payload_len_t;
  typedef logic [OutIndexWidth-1:0] out_index_t;
  typedef logic [OutLevelWidth-1:0] out_level_t;

  typedef logic [ThresholdWidth-1:0] threshold_t;

  // the mark fields are kept on first beats only
  typedef struct packed {
    class_t cls;
    logic   first;
    logic   last;
    logic   input_mark;
    logic   markable;
    logic   rewritten;
    data_t  data;
  } out_beat_t;

  // bits that change when the core sets CE, check bytes by the check of that one bit
  localparam header_t CeFlip = '{
      crc_low: CrcCeDelta[7:0],
      crc_high: CrcCeDelta[15:8],
      ce: 1'b1,
      default: '0
  };

  // beats of a cell not yet presented are dropped from the output stage during a flush, which
  // never holds a whole cell, so a dropped cell always ends on the read side
  if (OutDepth >= SlotCycles) begin : g_out_depth
    $error("mv_egress expects an output stage shorter than a cell");
  end

  logic flushing;
  assign flushing = flush.flushing[Index];

  // arriving beats
  logic in_valid;
  logic in_first;
  logic in_last;
  logic in_mark;
  data_t in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the class and the payload length matter here
  header_t in_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_valid  = cells.valid[Index];
  assign in_first  = cells.first[Index];
  assign in_last   = cells.last[Index];
  assign in_mark   = cells.mark[Index];
  assign in_data   = cells.data[Index];
  assign in_header = header_t'(in_data[HeaderWidth-1:0]);

  // free cell slots, lowest free slot first
  slot_mask_t free_q;
  logic alloc;
  slot_t alloc_slot;
  slot_mask_t release_mask;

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
      free_q <= (free_q & ~(slot_mask_t'(alloc) << alloc_slot)) | release_mask;
    end
  end

  // input-side mark of each stored cell
  logic [EgressCells-1:0] slot_mark_q;

  always_ff @(posedge clk) begin
    if (!rst_n) slot_mark_q <= '0;
    else if (alloc) slot_mark_q[alloc_slot] <= in_mark;
  end

  // cell being written
  slot_t wr_slot_q;
  beat_t wr_beat_q;
  class_t wr_class_q;
  payload_len_t wr_len_q;
  slot_t wr_slot;
  beat_t wr_beat;
  logic append;
  logic arrival_drop;
  logic arriving;

  // a cell whose last beat arrives during a flush is dropped instead of queued
  assign alloc = in_valid && in_first;
  assign wr_slot = in_first ? alloc_slot : wr_slot_q;
  assign wr_beat = in_first ? '0 : wr_beat_q;
  assign append = in_valid && in_last && !in_first && !flushing;
  assign arrival_drop = in_valid && in_last && !in_first && flushing;
  assign arriving = in_valid || (wr_beat_q != '0);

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
  logic ram_read;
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
      .rd_en  (ram_read),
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
  logic pick_open;
  logic [DeficitWidth-1:0] pick_rest;
  slot_t pick_slot;
  logic commit;
  logic cur_valid_q;
  logic cur_chosen_q;
  slot_t cur_slot_q;
  class_t cur_class_q;
  logic cur_open_q;
  logic [DeficitWidth-1:0] cur_rest_q;
  logic list_drop;
  class_t list_drop_class;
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

  // during a flush the lists lose one cell per cycle, lowest class first
  always_comb begin
    list_drop_class = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (waiting[c]) list_drop_class = class_t'(c);
    end
  end

  assign list_drop = flushing && (waiting != '0);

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
        pop  = (commit && (cur_class_q == class_t'(c))) ||
            (list_drop && (list_drop_class == class_t'(c)));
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
  logic due;
  logic picker_due;

  mv_egress_drr #(
      .DeficitWidth(DeficitWidth)
  ) u_drr (
      .clk         (clk),
      .rst_n       (rst_n),
      .class_tier  (cfg.active.class_tier),
      .quantum     (cfg.active.drr_quantum),
      .waiting     (waiting),
      .single      (single),
      .head_len    (head_len),
      .clear       (flushing),
      .enable      (picker_due),
      .charge      (commit),
      .charge_class(cur_class_q),
      .charge_open (cur_open_q),
      .charge_rest (cur_rest_q),
      .pick_valid  (pick_valid),
      .pick_class  (pick_class),
      .pick_open   (pick_open),
      .pick_rest   (pick_rest)
  );

  // cell being read
  beat_t rd_beat_q;
  beat_t rd_addr_beat_q;
  logic chosen;
  logic changed;
  logic next_ready;
  logic cancel;
  logic take;
  logic fresh;
  logic reader_free;
  logic room;
  logic rd_current;
  logic rd_last;
  logic rd_pending_q;
  logic rd_first_q;
  logic rd_last_q;
  class_t rd_class_q;
  slot_t rd_slot_q;
  out_level_t out_level_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the presented beat needs only its rewrite state, the other mark fields serve the waiting beats
  out_beat_t out_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_pop;

  // a cell is only chosen, and stays in its class list, until its first beat is presented. If the
  // offered class changes before then, the cell is dropped in the same cycle and the new choice
  // reads its first beat at once, so the new cell follows the presented one without a gap.
  assign chosen = cur_valid_q && cur_chosen_q;
  assign commit = chosen && tx_tvalid && out_head.first;
  assign changed = (pick_class != cur_class_q);

  // keep the choice when the presented cell ends now and the chosen first beat is next, because a
  // new choice would be read a cycle too late for it
  assign next_ready = out_pop && out_head.last && (out_level_q > out_level_t'(1) || rd_pending_q);
  assign cancel = chosen && !commit && (flushing || (changed && !next_ready));

  assign rd_current = cur_valid_q && !cancel && room;
  assign rd_last = rd_current && (rd_beat_q == beat_t'(SlotCycles - 1));
  assign due = !flushing && (!cur_valid_q || rd_last || cancel);
  assign take = pick_valid && due;
  assign fresh = take && (!cur_valid_q || cancel);
  assign rd_en = rd_current || (fresh && room);

  // the address and the buffer enable leave out the pick's fit tests and the room after a drop,
  // which would not meet timing, so a read can be wasted but never missed
  assign reader_free = !cur_valid_q || cancel;
  assign rd_addr = reader_free ? {pick_slot, beat_t'(0)} : {cur_slot_q, rd_addr_beat_q};
  assign ram_read = chosen || (32'(out_level_q) + 32'(rd_pending_q) < OutDepth);

  // a chosen cell is never read to its end, so the picker steps on the end of a committed cell
  // without waiting for the cancel logic
  assign picker_due = !flushing && (!cur_valid_q ||
      (!cur_chosen_q && rd_beat_q == beat_t'(SlotCycles - 1) &&
       32'(out_level_q) + 32'(rd_pending_q) < OutDepth));

  always_comb begin
    release_mask = '0;
    if (rd_last) release_mask[cur_slot_q] = 1'b1;
    if (list_drop) release_mask[head_q[list_drop_class]] = 1'b1;
    if (arrival_drop) release_mask[wr_slot_q] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_chosen_q <= 1'b0;
      cur_slot_q <= '0;
      cur_class_q <= '0;
      cur_open_q <= 1'b0;
      cur_rest_q <= '0;
      rd_beat_q <= '0;
      rd_addr_beat_q <= '0;
      rd_pending_q <= 1'b0;
      rd_first_q <= 1'b0;
      rd_last_q <= 1'b0;
      rd_class_q <= '0;
      rd_slot_q <= '0;
    end else begin
      if (take) begin
        cur_valid_q  <= 1'b1;
        cur_chosen_q <= 1'b1;
        cur_slot_q   <= pick_slot;
        cur_class_q  <= pick_class;
        cur_open_q   <= pick_open;
        cur_rest_q   <= pick_rest;
      end else if (rd_last || cancel) begin
        cur_valid_q <= 1'b0;
      end else if (commit) begin
        cur_chosen_q <= 1'b0;
      end

      if (take) rd_beat_q <= beat_t'(fresh && room);
      else if (cancel) rd_beat_q <= '0;
      else if (rd_en) rd_beat_q <= rd_beat_q + beat_t'(1);

      // Synthesis shared the address bits, which load every macro of the buffer, with the
      // reader's control logic. The address therefore takes its beat from a copy of rd_beat_q
      // that counts from its own value, so that synthesis keeps the two apart.
      if (take) rd_addr_beat_q <= beat_t'(fresh && room);
      else if (cancel) rd_addr_beat_q <= '0;
      else if (rd_en) rd_addr_beat_q <= rd_addr_beat_q + beat_t'(1);

      rd_pending_q <= rd_en;
      rd_first_q <= rd_en && (fresh || rd_beat_q == '0);
      rd_last_q <= rd_last;
      rd_class_q <= fresh ? pick_class : cur_class_q;
      rd_slot_q <= rd_addr[AddrWidth-1:BeatWidth];
    end
  end

  // output stage, deep enough to read at full rate without looking at tready
  out_beat_t out_q[OutDepth];
  out_index_t out_head_q;
  logic presented_q;
  logic [OutDepth-1:0] last_at;
  logic out_has_last;
  out_level_t last_keep;
  logic open_cell;
  logic trim;
  out_level_t out_keep;
  logic out_push;
  out_index_t out_push_index;

  function automatic out_index_t out_index(input out_index_t base, input int offset);
    return out_index_t'((32'(base) + offset) % OutDepth);
  endfunction

  assign out_head = out_q[out_head_q];

  always_comb begin
    for (int k = 0; k < OutDepth; k++) begin
      last_at[k] = (32'(out_level_q) > k) && out_q[out_index(out_head_q, k)].last;
    end
    out_has_last = (last_at != '0);
    last_keep = out_level_q;
    for (int k = OutDepth - 1; k >= 0; k--) begin
      if (last_at[k]) last_keep = out_level_t'(k + 1);
    end
  end

  // on a flush or a cancelled choice only beats of the presented cell stay, the one whose first
  // beat has been on tx_tvalid, so a stalled port holds one cell and nothing behind it
  assign open_cell = presented_q && !out_has_last;
  assign trim = flushing || cancel;
  assign out_keep = !trim ? out_level_q : (presented_q ? last_keep : '0);
  assign out_push = rd_pending_q && (!trim || open_cell);
  assign out_pop = tx_tvalid && tx_tready;
  assign out_push_index = out_index(out_head_q, 32'(out_keep));

  // room is counted after the trim, so a new choice is read in the cycle that drops the old one
  assign room = 32'(out_keep) + 32'(out_push) < OutDepth;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head_q  <= '0;
      out_level_q <= '0;
      presented_q <= 1'b0;
    end else begin
      if (out_pop) out_head_q <= out_index(out_head_q, 1);
      out_level_q <= out_keep + out_level_t'(out_push) - out_level_t'(out_pop);
      presented_q <= (presented_q || (tx_tvalid && out_head.first)) && !(out_pop && out_head.last);
    end
  end

  // cells held by class, from the cycle after the last beat is written until the last beat is
  // accepted or the cell is discarded
  count_t held_q[NumClasses];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) held_q[c] <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        held_q[c] <= held_q[c] + count_t'(append && wr_class_q == class_t'(c))
            - count_t'(list_drop && list_drop_class == class_t'(c))
            - count_t'(out_pop && out_head.last && out_head.cls == class_t'(c));
      end
    end
  end

  // tiers whose next presented copy is marked at the output. Summing by fixed tiers, and looking
  // up only the tiers of the beats in the output stage, keeps the load on the tier fields low,
  // because they start the critical path of the picker.
  threshold_t egress_mark;
  logic [NumTiers-1:0] crowded;

  assign egress_mark = threshold_t'(cfg.active.egress_mark);

  always_comb begin
    for (int t = 0; t < NumTiers; t++) begin
      count_t at_or_above;
      at_or_above = '0;
      for (int k = 0; k < NumClasses; k++) begin
        if (cfg.active.class_tier[k] >= tier_t'(t)) at_or_above += held_q[k];
      end
      crowded[t] = (egress_mark != '0) && (threshold_t'(at_or_above) >= egress_mark);
    end
  end

  // The decision belongs to the cycle before presentation, which is not known while a first beat
  // waits behind the presented cell. Every first beat not on tx_tvalid is therefore rewritten
  // again each cycle with that cycle's decision, and the pins see only the register.
  /* verilator lint_off UNUSEDSIGNAL */
  // only ECT and CE matter here
  header_t rd_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_markable;
  logic rd_input_mark;
  logic rd_rewritten;
  logic [OutDepth-1:0] refresh;
  logic [OutDepth-1:0] rewritten_next;

  assign rd_header = header_t'(rd_data[HeaderWidth-1:0]);
  assign rd_markable = rd_first_q && rd_header.ect && !rd_header.ce;
  assign rd_input_mark = slot_mark_q[rd_slot_q];
  assign rd_rewritten = rd_markable &&
      (rd_input_mark || crowded[cfg.active.class_tier[rd_class_q]]);

  always_comb begin
    for (int k = 0; k < OutDepth; k++) begin
      refresh[k] = out_q[k].first && !(tx_tvalid && out_head_q == out_index_t'(k));
      rewritten_next[k] = out_q[k].markable &&
          (out_q[k].input_mark || crowded[cfg.active.class_tier[out_q[k].cls]]);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < OutDepth; k++) begin
      if (out_push && out_push_index == out_index_t'(k)) begin
        out_q[k] <= '{
            cls: rd_class_q,
            first: rd_first_q,
            last: rd_last_q,
            input_mark: rd_input_mark,
            markable: rd_markable,
            rewritten: rd_rewritten,
            data: rd_data ^ (rd_rewritten ? data_t'(CeFlip) : '0)
        };
      end else if (refresh[k]) begin
        out_q[k].rewritten <= rewritten_next[k];
        out_q[k].data <= out_q[k].data ^
            ((rewritten_next[k] != out_q[k].rewritten) ? data_t'(CeFlip) : '0);
      end
    end
  end

  assign tx_tvalid = rst_n && (out_level_q != '0) && (presented_q || !flushing);
  assign tx_tdata  = out_head.data;
  assign tx_tlast  = tx_tvalid && out_head.last;
  assign tx_tkeep  = '1;

  // credit and service report, with the mark of the presented copy
  logic   sent_q;
  class_t sent_class_q;
  logic   tx_rewritten_q;
  logic   sent_marked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
      sent_class_q <= '0;
      tx_rewritten_q <= 1'b0;
      sent_marked_q <= 1'b0;
    end else begin
      sent_q <= out_pop && tx_tlast;
      sent_class_q <= out_head.cls;
      if (tx_tvalid && out_head.first) tx_rewritten_q <= out_head.rewritten;
      sent_marked_q <= out_pop && tx_tlast && tx_rewritten_q;
    end
  end

  // discarded cells, several can be found in one cycle and are reported one per cycle
  count_t drop_pending_q[NumClasses];
  logic [NumClasses-1:0] drop_waiting;
  logic drop_report;
  class_t drop_class;

  always_comb begin
    drop_class = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      drop_waiting[c] = (drop_pending_q[c] != '0);
      if (drop_waiting[c]) drop_class = class_t'(c);
    end
  end

  // a served cell's credit goes first, a discard waits a cycle
  assign drop_report = (drop_waiting != '0) && !sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) drop_pending_q[c] <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        drop_pending_q[c] <= drop_pending_q[c]
            + count_t'(list_drop && (list_drop_class == class_t'(c)))
            + count_t'(arrival_drop && (wr_class_q == class_t'(c)))
            - count_t'(drop_report && (drop_class == class_t'(c)));
      end
    end
  end

  assign credit.credit_return[Index] = sent_q || drop_report;
  assign stats.discarded[Index] = drop_report;
  assign stats.discard_class[Index] = drop_class;

  // everything but the presented cell holds up the flush. Only a chosen cell is trimmed outside a
  // flush, and it holds up the flush by itself, so the trim is taken from the flush alone to keep
  // the offer off this output.
  out_level_t flush_keep;

  assign flush_keep = presented_q ? last_keep : '0;

  assign flush.egress_busy[Index] = arriving || (waiting != '0) || chosen ||
      (flushing && ((rd_pending_q && !open_cell) || (flush_keep != out_level_q))) ||
      (drop_waiting != '0);

  assign stats.served[Index] = sent_q;
  assign stats.out_class[Index] = sent_class_q;
  assign stats.marked[Index] = sent_marked_q;
  assign stats.mark_class[Index] = sent_class_q;

endmodule
