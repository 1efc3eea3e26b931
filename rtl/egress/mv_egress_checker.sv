module mv_egress_checker
  import mv_pkg::*;
#(
    parameter int CountWidth = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [NumClasses-1:0][TierWidth-1:0] class_tier,
    input logic [NumClasses-1:0][QuantumWidth-1:0] quantum,
    input logic [EgressMarkWidth-1:0] egress_mark,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic in_mark,
    input data_t in_data,
    input logic alloc,
    input logic append,
    input logic [$clog2(EgressCells)-1:0] wr_slot_q,
    input class_t wr_class_q,
    input logic [PayloadLenWidth-1:0] wr_len_q,
    input logic list_drop,
    input logic [$clog2(EgressCells)-1:0] list_drop_slot,
    input logic [EgressCells-1:0] free_q,
    input logic [CountWidth-1:0] count_q[NumClasses],
    input logic [NumClasses-1:0] waiting,
    input logic pick_valid,
    input class_t pick_class,
    input logic take,
    input logic commit,
    input logic chosen,
    input logic cur_valid_q,
    input logic [$clog2(EgressCells)-1:0] cur_slot_q,
    input class_t cur_class_q,
    input logic rd_en,
    input beat_t rd_beat_q,
    input beat_t rd_addr_beat_q,
    input logic ram_read,
    input logic rd_last,
    input logic picker_due,
    input logic tx_tvalid,
    input logic tx_tready,
    input data_t tx_tdata,
    input keep_t tx_tkeep,
    input logic tx_tlast,
    input logic sent_q,
    input class_t sent_class,
    input logic marked,
    input class_t mark_class,
    input logic flushing,
    input logic presented_q,
    input logic discarded,
    input logic credit_return,
    input logic egress_busy
);

  // arrival framing
  logic  in_busy_q;
  beat_t in_beat_q;
  beat_t in_beat;

  assign in_beat = in_first ? '0 : in_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_busy_q <= 1'b0;
      in_beat_q <= '0;
    end else if (in_valid) begin
      in_busy_q <= !in_last;
      in_beat_q <= in_beat + beat_t'(1);
    end
  end

  // transmit stalls, and flushes that meet a cell on the bus
  logic [1:0] stall_q;
  logic taken_q;
  logic flushing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= '0;
      taken_q <= 1'b0;
      flushing_q <= 1'b0;
    end else begin
      if (tx_tvalid && !tx_tready) stall_q <= (stall_q == 2'd3) ? stall_q : stall_q + 2'd1;
      else stall_q <= '0;
      if (tx_tvalid && tx_tready) taken_q <= !tx_tlast;
      flushing_q <= flushing;
    end
  end

  c_tx_stall_three :
  cover property (@(posedge clk) disable iff (!rst_n) stall_q == 2'd3 && tx_tvalid && !tx_tready);

  c_flush_cell_half_sent :
  cover property (@(posedge clk) disable iff (!rst_n) flushing && !flushing_q && presented_q && taken_q);

  c_flush_first_beat_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      flushing && !flushing_q && presented_q && !taken_q);

  a_first_starts_cell :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !in_busy_q)
  else $error("egress: first beat inside a cell");

  a_beat_inside_cell :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_first |-> in_busy_q)
  else $error("egress: beat outside a cell");

  a_beats_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) in_busy_q |-> in_valid)
  else $error("egress: gap inside an arriving cell");

  a_last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (in_last == (in_beat == beat_t'(SlotCycles - 1))))
  else $error("egress: last flag not on beat S-1");

  // the scheduler's credits leave a free slot for every arriving cell
  a_room_for_cell :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_q != '0)
  else $error("egress: cell arrived with the buffer full");

  // slot accounting
  int unsigned used;
  int unsigned held;

  always_comb begin
    used = 0;
    for (int s = 0; s < EgressCells; s++) used += 32'(!free_q[s]);
    // a chosen cell is still counted in its class list
    held = 32'(in_busy_q) + 32'(cur_valid_q && !chosen);
    for (int c = 0; c < NumClasses; c++) held += 32'(count_q[c]);
  end

  a_slots_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) used == held)
  else $error("egress: %0d slots in use, %0d cells held", used, held);

  a_pick_from_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> waiting[pick_class])
  else $error("egress: pick from an empty class");

  // a chosen cell is never read to its end before it is presented, which holds while the output
  // stage is shorter than a cell
  a_chosen_not_read_out :
  assert property (@(posedge clk) disable iff (!rst_n) rd_last |-> !chosen)
  else $error("egress: a chosen cell read whole before it was presented");

  a_read_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ram_read)
  else $error("egress: a beat read with the buffer read disabled");

  a_address_beat_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rd_addr_beat_q == rd_beat_q)
  else $error("egress: address beat %0d, reader beat %0d", rd_addr_beat_q, rd_beat_q);

  a_picker_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    picker_due == (!flushing && (!cur_valid_q || rd_last)))
  else $error("egress: picker enable differs from the cell being due");

  // queued cells with the cycles since their last beat arrived, saturating at the lead
  localparam int LeadCycles = 3;
  localparam int WaitWidth = $clog2(LeadCycles + 1);

  typedef logic [WaitWidth-1:0] wait_t;

  logic [EgressCells-1:0] queued_q;
  wait_t wait_q[EgressCells];
  class_t slot_class_q[EgressCells];
  logic [PayloadLenWidth-1:0] slot_len_q[EgressCells];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      for (int s = 0; s < EgressCells; s++) begin
        wait_q[s] <= '0;
        slot_class_q[s] <= '0;
        slot_len_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < EgressCells; s++) begin
        if (wait_q[s] != wait_t'(LeadCycles)) wait_q[s] <= wait_q[s] + wait_t'(1);
      end
      if (commit) queued_q[cur_slot_q] <= 1'b0;
      if (list_drop) queued_q[list_drop_slot] <= 1'b0;
      if (append) begin
        queued_q[wr_slot_q] <= 1'b1;
        wait_q[wr_slot_q] <= wait_t'(1);
        slot_class_q[wr_slot_q] <= wr_class_q;
        slot_len_q[wr_slot_q] <= wr_len_q;
      end
    end
  end

  int unsigned queued_count;

  always_comb begin
    queued_count = 0;
    for (int s = 0; s < EgressCells; s++) queued_count += 32'(queued_q[s]);
  end

  a_queued_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) queued_count == held - 32'(in_busy_q) -
      32'(cur_valid_q && !chosen))
  else $error("egress: %0d cells tracked as queued, class lists disagree", queued_count);

  // back to back on a ready port, while every queued cell of the top tier fits its quantum
  tier_t top_tier;
  logic quanta_full;
  logic [1:0] quanta_full_q;
  logic eligible;
  logic tail_q;

  always_comb begin
    top_tier = '0;
    for (int s = 0; s < EgressCells; s++) begin
      if (queued_q[s] && class_tier[slot_class_q[s]] > top_tier)
        top_tier = class_tier[slot_class_q[s]];
    end
    quanta_full = 1'b1;
    eligible = 1'b0;
    for (int s = 0; s < EgressCells; s++) begin
      if (queued_q[s] && class_tier[slot_class_q[s]] == top_tier &&
          32'(quantum[slot_class_q[s]]) < 32'(slot_len_q[s]))
        quanta_full = 1'b0;
      if (queued_q[s] && wait_q[s] == wait_t'(LeadCycles)) eligible = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quanta_full_q <= '0;
      tail_q <= 1'b0;
    end else begin
      quanta_full_q <= {quanta_full_q[0], quanta_full};
      tail_q <= tx_tvalid && tx_tready && tx_tlast && !flushing;
    end
  end

  a_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_q && !flushing && eligible && quanta_full && quanta_full_q == 2'b11 |-> tx_tvalid)
  else $error("egress: gap after a cell with a cell queued for %0d cycles", LeadCycles);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    tail_q && !flushing && eligible && quanta_full && quanta_full_q == 2'b11 && tx_tvalid);

  // tier order, by the tiers before a copy for a cell presented within two cycles after it
  logic [NumClasses-1:0][TierWidth-1:0] tier_q;
  logic [NumClasses-1:0][TierWidth-1:0] old_tier_q;
  logic [1:0] since_copy_q;
  logic tier_copy;
  logic [NumClasses-1:0][TierWidth-1:0] old_tier;
  logic passed_new;
  logic passed_old;

  assign tier_copy = (class_tier != tier_q);
  assign old_tier  = tier_copy ? tier_q : old_tier_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tier_q <= class_tier;
      old_tier_q <= class_tier;
      since_copy_q <= 2'd3;
    end else begin
      tier_q <= class_tier;
      if (tier_copy) begin
        old_tier_q   <= tier_q;
        since_copy_q <= 2'd1;
      end else if (since_copy_q != 2'd3) begin
        since_copy_q <= since_copy_q + 2'd1;
      end
    end
  end

  always_comb begin
    passed_new = 1'b0;
    passed_old = 1'b0;
    for (int s = 0; s < EgressCells; s++) begin
      if (queued_q[s] && s != 32'(cur_slot_q) && wait_q[s] == wait_t'(LeadCycles)) begin
        if (class_tier[slot_class_q[s]] > class_tier[cur_class_q]) passed_new = 1'b1;
        if (old_tier[slot_class_q[s]] > old_tier[cur_class_q]) passed_old = 1'b1;
      end
    end
  end

  a_tier_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> !passed_new || ((tier_copy || since_copy_q != 2'd3) && !passed_old))
  else
    $error(
        "egress: a cell presented ahead of a higher-tier cell queued %0d cycles before", LeadCycles
    );

  c_tier_copy_presented :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit && (tier_copy || since_copy_q != 2'd3) && passed_new);

  // transmit handshake
  beat_t tx_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tx_beat_q <= '0;
    else if (tx_tvalid && tx_tready) tx_beat_q <= tx_beat_q + beat_t'(1);
  end

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      tx_tdata
  ) && $stable(
      tx_tlast
  ))
  else $error("egress: transmit beat changed before it was accepted");

  a_tx_keep :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid |-> tx_tkeep == '1)
  else $error("egress: tkeep not all ones");

  a_tx_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid |-> (tx_tlast == (tx_beat_q == beat_t'(SlotCycles - 1))))
  else $error("egress: tlast not on beat S-1");

  a_credit_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) sent_q |-> $past(
      tx_tvalid && tx_tready && tx_tlast
  ))
  else $error("egress: credit without a sent cell");

  // congestion marks: the first beat as it arrived, the input-side mark, and the cells held
  localparam header_t CeFlip = '{
      crc_low: CrcCeDelta[7:0],
      crc_high: CrcCeDelta[15:8],
      ce: 1'b1,
      default: '0
  };

  data_t arriving_beat_q;
  logic arriving_mark_q;
  data_t slot_beat_q[EgressCells];
  logic [EgressCells-1:0] slot_mark_q;
  logic presenting_q;
  class_t presenting_class_q;

  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      arriving_beat_q <= in_data;
      arriving_mark_q <= in_mark;
    end
    if (append) begin
      slot_beat_q[wr_slot_q] <= arriving_beat_q;
      slot_mark_q[wr_slot_q] <= arriving_mark_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presenting_q <= 1'b0;
      presenting_class_q <= '0;
    end else if (commit) begin
      presenting_q <= 1'b1;
      presenting_class_q <= slot_class_q[cur_slot_q];
    end else if (tx_tvalid && tx_tready && tx_tlast) begin
      presenting_q <= 1'b0;
    end
  end

  // queued cells by the class recorded for their slot
  int unsigned queued_class_q[NumClasses];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) queued_class_q[c] <= 0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        queued_class_q[c] <= queued_class_q[c] + 32'(append && wr_class_q == class_t'(c))
            - 32'(commit && slot_class_q[cur_slot_q] == class_t'(c))
            - 32'(list_drop && slot_class_q[list_drop_slot] == class_t'(c));
      end
    end
  end

  // classes whose copy would be marked at its output if presented in the next cycle
  int unsigned held_total;
  logic [NumClasses-1:0] crowded;
  logic [NumClasses-1:0] crowded_q;
  logic [EgressMarkWidth-1:0] egress_mark_q;

  always_comb begin
    held_total = 32'(presenting_q);
    for (int k = 0; k < NumClasses; k++) held_total += queued_class_q[k];
    for (int c = 0; c < NumClasses; c++) begin
      int unsigned at_or_above;
      at_or_above = 32'(presenting_q && class_tier[presenting_class_q] >= class_tier[c]);
      for (int k = 0; k < NumClasses; k++) begin
        if (class_tier[k] >= class_tier[c]) at_or_above += queued_class_q[k];
      end
      crowded[c] = egress_mark != '0 && at_or_above >= 32'(egress_mark);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crowded_q <= '0;
      egress_mark_q <= '0;
    end else begin
      crowded_q <= crowded;
      egress_mark_q <= egress_mark;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the flags alone, the whole beat is compared separately
  header_t arrived;
  header_t shown;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rewritten;
  logic rewrite_due;
  logic sent_rewritten_q;

  assign arrived = header_t'(slot_beat_q[cur_slot_q][HeaderWidth-1:0]);
  assign shown = header_t'(tx_tdata[HeaderWidth-1:0]);
  assign rewritten = tx_tdata != slot_beat_q[cur_slot_q];
  assign rewrite_due = arrived.ect && !arrived.ce &&
      (slot_mark_q[cur_slot_q] || crowded_q[slot_class_q[cur_slot_q]]);

  always_ff @(posedge clk) begin
    if (!rst_n) sent_rewritten_q <= 1'b0;
    else if (commit) sent_rewritten_q <= rewritten;
  end

  a_held_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= EgressCells)
  else $error("egress: %0d cells held", held_total);

  a_mark_rule :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> rewritten == rewrite_due)
  else
    $error(
        "egress: class %0d copy rewritten %0b, expected %0b",
        slot_class_q[cur_slot_q],
        rewritten,
        rewrite_due
    );

  a_ce_never_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) commit && arrived.ce |-> shown.ce)
  else $error("egress: CE cleared");

  a_rewrite_flag_and_check_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit && rewritten |-> tx_tdata == (slot_beat_q[cur_slot_q] ^ data_t'(CeFlip)))
  else $error("egress: a rewrite changed more than CE and the check bytes");

  a_rewrite_ect_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit && rewritten |-> arrived.ect && !arrived.ce)
  else $error("egress: a copy without ECT, or with CE set, rewritten");

  a_no_mark_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit && egress_mark_q == '0 && !slot_mark_q[cur_slot_q] |-> !rewritten)
  else $error("egress: a copy marked with the output mark off and no input mark");

  a_marked_when_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent_q |-> marked == sent_rewritten_q && mark_class == sent_class)
  else $error("egress: marked report %0b for a copy rewritten %0b", marked, sent_rewritten_q);

  a_marked_only_served :
  assert property (@(posedge clk) disable iff (!rst_n) marked |-> sent_q)
  else $error("egress: marked report without a served copy");

  c_mark_output :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit && rewritten && !slot_mark_q[cur_slot_q]);

  c_mark_input :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit && rewritten && slot_mark_q[cur_slot_q] && !crowded_q[slot_class_q[cur_slot_q]]);

  // output flush
  a_flush_presented_only :
  assert property (@(posedge clk) disable iff (!rst_n) flushing && tx_tvalid |-> presented_q)
  else $error("egress: a cell not yet presented shown during a flush");

  a_flush_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) flushing |-> !take && !commit)
  else $error("egress: a cell chosen or committed during a flush");

  a_discard_credit :
  assert property (@(posedge clk) disable iff (!rst_n) discarded |-> credit_return && !sent_q)
  else $error("egress: a discard without its credit");

  a_flush_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    flushing && !egress_busy |-> waiting == '0 && !chosen && !in_valid &&
    used <= 32'(cur_valid_q))
  else $error("egress: flush idle with cells held");

  a_credit_for_every_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid && tx_tready && tx_tlast |=> sent_q)
  else $error("egress: sent cell without a credit");

endmodule

bind mv_egress mv_egress_checker #(
    .CountWidth(CountWidth)
) u_egress_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .class_tier    (cfg.active.class_tier),
    .quantum       (cfg.active.drr_quantum),
    .egress_mark   (cfg.active.egress_mark),
    .in_valid      (in_valid),
    .in_first      (in_first),
    .in_last       (in_last),
    .in_mark       (in_mark),
    .in_data       (in_data),
    .alloc         (alloc),
    .append        (append),
    .wr_slot_q     (wr_slot_q),
    .wr_class_q    (wr_class_q),
    .wr_len_q      (wr_len_q),
    .list_drop     (list_drop),
    .list_drop_slot(head_q[list_drop_class]),
    .free_q        (free_q),
    .count_q       (count_q),
    .waiting       (waiting),
    .pick_valid    (pick_valid),
    .pick_class    (pick_class),
    .take          (take),
    .commit        (commit),
    .chosen        (chosen),
    .cur_valid_q   (cur_valid_q),
    .cur_slot_q    (cur_slot_q),
    .cur_class_q   (cur_class_q),
    .rd_en         (rd_en),
    .rd_beat_q     (rd_beat_q),
    .rd_addr_beat_q(rd_addr_beat_q),
    .ram_read      (ram_read),
    .rd_last       (rd_last),
    .picker_due    (picker_due),
    .tx_tvalid     (tx_tvalid),
    .tx_tready     (tx_tready),
    .tx_tdata      (tx_tdata),
    .tx_tkeep      (tx_tkeep),
    .tx_tlast      (tx_tlast),
    .sent_q        (sent_q),
    .sent_class    (stats.out_class[Index]),
    .marked        (stats.marked[Index]),
    .mark_class    (stats.mark_class[Index]),
    .flushing      (flushing),
    .presented_q   (presented_q),
    .discarded     (stats.discarded[Index]),
    .credit_return (credit.credit_return[Index]),
    .egress_busy   (flush.egress_busy[Index])
);
