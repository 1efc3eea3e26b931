module mv_xbar_checker
  import mv_pkg::*;
#(
    parameter string Unit = "buffer",
    parameter int Index = 0
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // each unit's bind uses its own subset of the ports
    input logic clk,
    input logic rst_n,
    input phase_t phase,
    input logic wr_en,
    input beat_t wr_beat,
    input logic rd_en,
    input beat_t rd_beat,
    input ptr_t rd_ptr,
    input logic read_valid,
    input ptr_t read_ptr,
    input port_mask_t read_mark,
    input port_mask_t in_valid,
    input data_t in_data[NumPorts],
    input port_mask_t in_mark[NumPorts],
    input port_mask_t src_valid,
    input port_t src[NumPorts],
    input port_mask_t cells_valid,
    input port_mask_t cells_first,
    input port_mask_t cells_last,
    input port_mask_t cells_mark,
    input data_t cells_data[NumPorts]
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam phase_t FirstPhase = phase_t'((PhDequeue + 4) % SlotCycles);
  localparam phase_t LastPhase = phase_t'((PhDequeue + 3) % SlotCycles);
  localparam int CommitToFirst = PhDequeue + 4 - PhCommit;

  if (Unit == "buffer") begin : g_buffer
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_bank_single_access : assert (!(wr_en && rd_en && wr_beat == rd_beat));
      end
    end

`ifndef SYNTHESIS
    a_no_bank_conflict :
    assert property (@(posedge clk) disable iff (!rst_n) wr_en && rd_en |-> wr_beat != rd_beat);
`endif
  end

  if (Unit == "read") begin : g_read
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_read_phase : assert (!rd_en || phase == read_phase(int'(rd_beat)));
      end
    end

`ifndef SYNTHESIS
    a_bank_in_its_phase :
    assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> phase == read_phase(
        int'(rd_beat)
    ));

    a_read_whole_cell :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase == phase_t'(PhDequeue) && read_valid |=> rd_en [* SlotCycles]);

    a_read_only_committed :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase == phase_t'(PhDequeue) && !read_valid |=> !rd_en [* SlotCycles]);

    a_read_pointer :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase == phase_t'(PhDequeue) && read_valid |=> rd_ptr == $past(
        read_ptr
    ));

    a_read_pointer_held :
    assert property (@(posedge clk) disable iff (!rst_n) rd_en && rd_beat != '0 |-> $stable(
        rd_ptr
    ));

    a_beat_one_cycle_later :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd_en |=> in_valid[Index]);

    a_no_beat_without_read :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && !rd_en |=> !in_valid[Index]);

    // the mark of each copy arrives a cycle after the pointer and leaves with beat 0
    localparam phase_t BeatZeroPhase = phase_t'((PhDequeue + 2) % SlotCycles);

    a_mark_with_first_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_mark[Index] != '0 |-> in_valid[Index] && phase == BeatZeroPhase);

    a_mark_carried :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase == phase_t'(PhDequeue) && read_valid |=> ##1 in_mark[Index] == $past(
        read_mark
    ));

    a_mark_only_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase == phase_t'(PhDequeue) && !read_valid |=> ##1 in_mark[Index] == '0);
`endif
  end

  if (Unit == "crossbar") begin : g_crossbar
`ifndef SYNTHESIS
    // reference selection: committed sources, applied to the next window
    port_mask_t commit_valid_q;
    port_t commit_src_q[NumPorts];
    port_mask_t window_valid_q;
    port_t window_src_q[NumPorts];
    data_t selected_q[NumPorts];
    data_t expected_q[NumPorts];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        commit_valid_q <= '0;
        window_valid_q <= '0;
      end else begin
        if (phase == phase_t'(PhCommit)) begin
          commit_valid_q <= src_valid;
          commit_src_q   <= src;
        end
        if (phase == phase_t'((PhDequeue + 1) % SlotCycles)) begin
          window_valid_q <= commit_valid_q;
          window_src_q   <= commit_src_q;
        end
      end
    end

    port_mask_t selected_mark_q;
    port_mask_t expected_mark_q;

    always_ff @(posedge clk) begin
      for (int out = 0; out < NumPorts; out++) begin
        selected_q[out] <= in_data[window_src_q[out]];
        expected_q[out] <= selected_q[out];
        selected_mark_q[out] <= in_mark[window_src_q[out]][out];
        expected_mark_q[out] <= selected_mark_q[out];
      end
    end

    for (genvar out = 0; out < NumPorts; out++) begin : g_out
      a_source_reads :
      assert property (@(posedge clk) disable iff (!rst_n)
          window_valid_q[out] |-> in_valid[window_src_q[out]]);

      a_first_marks_beat_zero :
      assert property (@(posedge clk) disable iff (!rst_n) cells_first[out] |-> phase == FirstPhase);

      a_last_marks_last_beat :
      assert property (@(posedge clk) disable iff (!rst_n) cells_last[out] |-> phase == LastPhase);

      a_first_opens_cell :
      assert property (@(posedge clk) disable iff (!rst_n)
          cells_first[out] |-> cells_valid[out] [* SlotCycles] ##0 cells_last[out]);

      a_valid_inside_cell :
      assert property (@(posedge clk) disable iff (!rst_n)
          cells_valid[out] && !cells_last[out] |=> cells_valid[out] && !cells_first[out]);

      a_valid_from_commit :
      assert property (@(posedge clk) disable iff (!rst_n) cells_first[out] |-> $past(
          src_valid[out], CommitToFirst
      ));

      a_beat_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          cells_valid[out] |-> cells_data[out] == expected_q[out]);

      a_mark_on_first :
      assert property (@(posedge clk) disable iff (!rst_n) cells_mark[out] |-> cells_first[out]);

      a_mark_of_source :
      assert property (@(posedge clk) disable iff (!rst_n)
          cells_first[out] |-> cells_mark[out] == expected_mark_q[out]);

      c_mark_carried :
      cover property (@(posedge clk) disable iff (!rst_n) cells_mark[out]);
    end
`endif
  end

endmodule

// the buffer has no reset of its own, so the check takes the reset of the cell reader beside it
// by an upward name
bind mv_cell_buffer mv_xbar_checker #(
    .Unit("buffer")
) u_buffer_checker (
    .clk        (clk),
    .rst_n      (u_cell_read.rst_n),
    .phase      ('0),
    .wr_en      (cbuf.wr_en),
    .wr_beat    (cbuf.wr_beat),
    .rd_en      (cbuf.rd_en),
    .rd_beat    (cbuf.rd_beat),
    .rd_ptr     (cbuf.rd_ptr),
    .read_valid (1'b0),
    .read_ptr   ('0),
    .read_mark  ('0),
    .in_valid   ('0),
    .in_data    ('{default: '0}),
    .in_mark    ('{default: '0}),
    .src_valid  ('0),
    .src        ('{default: '0}),
    .cells_valid('0),
    .cells_first('0),
    .cells_last ('0),
    .cells_mark ('0),
    .cells_data ('{default: '0})
);

bind mv_cell_read mv_xbar_checker #(
    .Unit ("read"),
    .Index(Index)
) u_xbar_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (slot.phase),
    .wr_en      (1'b0),
    .wr_beat    ('0),
    .rd_en      (cbuf.rd_en),
    .rd_beat    (cbuf.rd_beat),
    .rd_ptr     (cbuf.rd_ptr),
    .read_valid (read.valid),
    .read_ptr   (read.ptr),
    .read_mark  (read.mark),
    .in_valid   (xbar.in_valid),
    .in_data    ('{default: '0}),
    .in_mark    (xbar.in_mark),
    .src_valid  ('0),
    .src        ('{default: '0}),
    .cells_valid('0),
    .cells_first('0),
    .cells_last ('0),
    .cells_mark ('0),
    .cells_data ('{default: '0})
);

bind mv_crossbar mv_xbar_checker #(
    .Unit("crossbar")
) u_xbar_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (slot.phase),
    .wr_en      (1'b0),
    .wr_beat    ('0),
    .rd_en      (1'b0),
    .rd_beat    ('0),
    .rd_ptr     ('0),
    .read_valid (1'b0),
    .read_ptr   ('0),
    .read_mark  ('0),
    .in_valid   (xbar.in_valid),
    .in_data    (xbar.in_data),
    .in_mark    (xbar.in_mark),
    .src_valid  (sched.src_valid),
    .src        (sched.src),
    .cells_valid(cells.valid),
    .cells_first(cells.first),
    .cells_last (cells.last),
    .cells_mark (cells.mark),
    .cells_data (cells.data)
);
