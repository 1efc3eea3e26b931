module mv_egress_checker
  import mv_pkg::*;
#(
    parameter int CountWidth = 7
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic alloc,
    input logic [EgressCells-1:0] free_q,
    input logic [CountWidth-1:0] count_q[NumClasses],
    input logic [NumClasses-1:0] waiting,
    input logic pick_valid,
    input class_t pick_class,
    input logic take,
    input logic commit,
    input logic chosen,
    input logic cur_valid_q,
    input logic rd_last,
    input logic tx_tvalid,
    input logic tx_tready,
    input data_t tx_tdata,
    input keep_t tx_tkeep,
    input logic tx_tlast,
    input logic sent_q,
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
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_first     (in_first),
    .in_last      (in_last),
    .alloc        (alloc),
    .free_q       (free_q),
    .count_q      (count_q),
    .waiting      (waiting),
    .pick_valid   (pick_valid),
    .pick_class   (pick_class),
    .take         (take),
    .commit       (commit),
    .chosen       (chosen),
    .cur_valid_q  (cur_valid_q),
    .rd_last      (rd_last),
    .tx_tvalid    (tx_tvalid),
    .tx_tready    (tx_tready),
    .tx_tdata     (tx_tdata),
    .tx_tkeep     (tx_tkeep),
    .tx_tlast     (tx_tlast),
    .sent_q       (sent_q),
    .flushing     (flushing),
    .presented_q  (presented_q),
    .discarded    (stats.discarded[Index]),
    .credit_return(credit.credit_return[Index]),
    .egress_busy  (flush.egress_busy[Index])
);
