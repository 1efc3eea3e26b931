module mv_stats
  import mv_pkg::*;
#(
    localparam int SetWidth = 4
) (
    input logic clk,
    input logic rst_n,
    mv_stats_if.csr stats,
    input sbe_count_t sbe_count[NumPorts][NumMems],
    input mem_mask_t dbe_mask[NumPorts],
    input logic clear_req,
    output logic clear_busy,
    input logic read_req,
    input logic [SetWidth-1:0] read_set,
    input port_t read_port,
    input class_t read_sub,
    output logic read_valid,
    output logic [CounterWidth-1:0] read_data
);

  // counter sets, the set field of STAT_SELECT
  localparam int NumSets = 9;
  localparam int SetAccepted = 0;
  localparam int SetDropped = 1;
  localparam int SetFlushed = 2;
  localparam int SetMalformed = 3;
  localparam int SetServed = 4;
  localparam int SetDiscarded = 5;
  localparam int SetCorrected = 6;
  localparam int SetUncorrectable = 7;
  localparam int SetMarked = 8;

  // drain round, one visit of every bank entry per Slots cycles
  localparam int Slots = 32;
  localparam int DrainWidth = $clog2(Slots);

  // per input or output and class sets fill whole banks, because N x 8 is a multiple of 32
  localparam int ClassEntries = NumPorts * NumClasses;
  localparam int ClassBanks = ClassEntries / Slots;
  localparam int MaxBanks = (ClassBanks > NumMems) ? ClassBanks : NumMems;
  localparam int BankWidth = $clog2(MaxBanks);

  typedef logic [DrainWidth-1:0] entry_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [CounterWidth-1:0] counter_t;

  // event inputs
  port_mask_t accepted_q;
  port_mask_t dropped_q;
  port_mask_t flushed_q;
  port_mask_t malformed_q;
  port_mask_t served_q;
  port_mask_t discarded_q;
  port_mask_t marked_q;
  class_t in_class_q[NumPorts];
  class_t flush_class_q[NumPorts];
  class_t out_class_q[NumPorts];
  class_t discard_class_q[NumPorts];
  class_t mark_class_q[NumPorts];
  len_t flush_count_q[NumPorts];
  mem_mask_t dbe_mask_q[NumPorts];
  sbe_count_t sbe_q[NumPorts][NumMems];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= '0;
      dropped_q <= '0;
      flushed_q <= '0;
      malformed_q <= '0;
      served_q <= '0;
      discarded_q <= '0;
      marked_q <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        flush_count_q[p] <= '0;
        dbe_mask_q[p] <= '0;
        for (int m = 0; m < NumMems; m++) sbe_q[p][m] <= '0;
      end
    end else begin
      accepted_q <= stats.accepted;
      dropped_q <= stats.dropped;
      flushed_q <= stats.flushed;
      malformed_q <= stats.malformed;
      served_q <= stats.served;
      discarded_q <= stats.discarded;
      marked_q <= stats.marked;
      for (int p = 0; p < NumPorts; p++) begin
        flush_count_q[p] <= stats.flush_count[p];
        dbe_mask_q[p] <= dbe_mask[p];
        for (int m = 0; m < NumMems; m++) sbe_q[p][m] <= sbe_count[p][m];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      in_class_q[p] <= stats.in_class[p];
      flush_class_q[p] <= stats.flush_class[p];
      out_class_q[p] <= stats.out_class[p];
      discard_class_q[p] <= stats.discard_class[p];
      mark_class_q[p] <= stats.mark_class[p];
    end
  end

  // increments per counter
  logic [ClassEntries-1:0] accepted_inc;
  logic [ClassEntries-1:0] dropped_inc;
  logic [ClassEntries-1:0][LenWidth-1:0] flushed_inc;
  logic [ClassEntries-1:0] served_inc;
  logic [ClassEntries-1:0] discarded_inc;
  logic [ClassEntries-1:0] marked_inc;
  logic [NumPorts-1:0] malformed_inc;
  logic [NumMems-1:0][NumPorts-1:0][SbeCountWidth-1:0] corrected_inc;
  logic [NumMems-1:0][NumPorts-1:0] uncorrectable_inc;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        accepted_inc[p*NumClasses+c] = accepted_q[p] && (in_class_q[p] == class_t'(c));
        dropped_inc[p*NumClasses+c] = dropped_q[p] && (in_class_q[p] == class_t'(c));
        flushed_inc[p*NumClasses+c] = (flushed_q[p] && (flush_class_q[p] == class_t'(c))) ?
            flush_count_q[p] : '0;
        served_inc[p*NumClasses+c] = served_q[p] && (out_class_q[p] == class_t'(c));
        discarded_inc[p*NumClasses+c] = discarded_q[p] && (discard_class_q[p] == class_t'(c));
        marked_inc[p*NumClasses+c] = marked_q[p] && (mark_class_q[p] == class_t'(c));
      end
      malformed_inc[p] = malformed_q[p];
      for (int m = 0; m < NumMems; m++) begin
        corrected_inc[m][p] = sbe_q[p][m];
        uncorrectable_inc[m][p] = dbe_mask_q[p][m];
      end
    end
  end

  // drain sequencer, a clear sweep is a round that writes zeros
  entry_t pointer_q;
  logic [Slots-1:0] visit_q;
  logic sweep_q;
  logic sweep_user_q;
  logic clear_pending_q;
  logic valid1_q;
  logic zero1_q;
  logic user1_q;
  logic valid2_q;
  logic user2_q;
  entry_t pointer1_q;
  entry_t pointer2_q;
  logic round_end;

  assign round_end = (pointer_q == entry_t'(Slots - 1));

  // the first round after reset is a sweep, which software does not see as a clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
      visit_q <= Slots'(1);
      sweep_q <= 1'b1;
      sweep_user_q <= 1'b0;
      clear_pending_q <= 1'b0;
      valid1_q <= 1'b0;
      zero1_q <= 1'b0;
      user1_q <= 1'b0;
      valid2_q <= 1'b0;
      user2_q <= 1'b0;
      pointer1_q <= '0;
      pointer2_q <= '0;
    end else begin
      pointer_q <= pointer_q + entry_t'(1);
      visit_q   <= {visit_q[Slots-2:0], visit_q[Slots-1]};
      if (round_end) begin
        sweep_q <= clear_pending_q;
        sweep_user_q <= clear_pending_q;
      end
      clear_pending_q <= clear_req || (clear_pending_q && !round_end);
      valid1_q <= 1'b1;
      zero1_q <= sweep_q;
      user1_q <= sweep_q && sweep_user_q;
      pointer1_q <= pointer_q;
      valid2_q <= valid1_q;
      user2_q <= user1_q;
      pointer2_q <= pointer1_q;
    end
  end

  assign clear_busy = clear_pending_q || (sweep_q && sweep_user_q) || user1_q || user2_q;

  // counter banks
  counter_t bank_data[NumSets][MaxBanks];

  for (genvar b = 0; b < ClassBanks; b++) begin : g_class_bank
    mv_stats_bank #(
        .Entries (Slots),
        .Slots   (Slots),
        .IncWidth(1)
    ) u_accepted (
        .clk        (clk),
        .rst_n      (rst_n),
        .inc        (accepted_inc[b*Slots+:Slots]),
        .visit      (visit_q),
        .visit_entry(pointer_q),
        .zero_sum   (zero1_q),
        .write_valid(valid2_q),
        .write_entry(pointer2_q),
        .write_data (bank_data[SetAccepted][b])
    );

    mv_stats_bank #(
        .Entries (Slots),
        .Slots   (Slots),
        .IncWidth(1)
    ) u_dropped (
        .clk        (clk),
        .rst_n      (rst_n),
        .inc        (dropped_inc[b*Slots+:Slots]),
        .visit      (visit_q),
        .visit_entry(pointer_q),
        .zero_sum   (zero1_q),
        .write_valid(valid2_q),
        .write_entry(pointer2_q),
        .write_data (bank_data[SetDropped][b])
    );

    mv_stats_bank #(
        .Entries (Slots),
        .Slots   (Slots),
        .IncWidth(LenWidth)
    ) u_flushed (
        .clk        (clk),
        .rst_n      (rst_n),
        .inc        (flushed_inc[b*Slots+:Slots]),
        .visit      (visit_q),
        .visit_entry(pointer_q),
        .zero_sum   (zero1_q),
        .write_valid(valid2_q),
        .write_entry(pointer2_q),
        .write_data (bank_data[SetFlushed][b])
    );

    mv_stats_bank #(
        .Entries (Slots),
        .Slots   (Slots),
        .IncWidth(1)
    ) u_served (
        .clk        (clk),
        .rst_n      (rst_n),
        .inc        (served_inc[b*Slots+:Slots]),
        .visit      (visit_q),
        .visit_entry(pointer_q),
        .zero_sum   (zero1_q),
        .write_valid(valid2_q),
        .write_entry(pointer2_q),
        .write_data (bank_data[SetServed][b])
    );

    mv_stats_bank #(
        .Entries (Slots),
        .Slots   (Slots),
        .IncWidth(1)
    ) u_discarded (
        .clk        (clk),
        .rst_n      (rst_n),
        .inc        (discarded_inc[b*Slots+:Slots]),
        .visit      (visit_q),
        .visit_entry(pointer_q),
        .zero_sum   (zero1_q),
        .write_valid(valid2_q),
        .write_entry(pointer2_q),
        .write_data (bank_data[SetDiscarded][b])
    );

    mv_stats_bank #(
        .Entries (Slots),
        .Slots   (Slots),
        .IncWidth(1)
    ) u_marked (
        .clk        (clk),
        .rst_n      (rst_n),
        .inc        (marked_inc[b*Slots+:Slots]),
        .visit      (visit_q),
        .visit_entry(pointer_q),
        .zero_sum   (zero1_q),
        .write_valid(valid2_q),
        .write_entry(pointer2_q),
        .write_data (bank_data[SetMarked][b])
    );
  end

  mv_stats_bank #(
      .Entries (NumPorts),
      .Slots   (Slots),
      .IncWidth(1)
  ) u_malformed (
      .clk        (clk),
      .rst_n      (rst_n),
      .inc        (malformed_inc),
      .visit      (visit_q[NumPorts-1:0]),
      .visit_entry(pointer_q),
      .zero_sum   (zero1_q),
      .write_valid(valid2_q),
      .write_entry(pointer2_q),
      .write_data (bank_data[SetMalformed][0])
  );

  for (genvar m = 0; m < NumMems; m++) begin : g_memory_bank
    mv_stats_bank #(
        .Entries (NumPorts),
        .Slots   (Slots),
        .IncWidth(SbeCountWidth)
    ) u_corrected (
        .clk        (clk),
        .rst_n      (rst_n),
        .inc        (corrected_inc[m]),
        .visit      (visit_q[NumPorts-1:0]),
        .visit_entry(pointer_q),
        .zero_sum   (zero1_q),
        .write_valid(valid2_q),
        .write_entry(pointer2_q),
        .write_data (bank_data[SetCorrected][m])
    );

    mv_stats_bank #(
        .Entries (NumPorts),
        .Slots   (Slots),
        .IncWidth(1)
    ) u_uncorrectable (
        .clk        (clk),
        .rst_n      (rst_n),
        .inc        (uncorrectable_inc[m]),
        .visit      (visit_q[NumPorts-1:0]),
        .visit_entry(pointer_q),
        .zero_sum   (zero1_q),
        .write_valid(valid2_q),
        .write_entry(pointer2_q),
        .write_data (bank_data[SetUncorrectable][m])
    );
  end

  // unused bank positions
  for (genvar b = ClassBanks; b < MaxBanks; b++) begin : g_class_spare
    assign bank_data[SetAccepted][b] = '0;
    assign bank_data[SetDropped][b] = '0;
    assign bank_data[SetFlushed][b] = '0;
    assign bank_data[SetServed][b] = '0;
    assign bank_data[SetDiscarded][b] = '0;
    assign bank_data[SetMarked][b] = '0;
  end
  for (genvar b = 1; b < MaxBanks; b++) begin : g_malformed_spare
    assign bank_data[SetMalformed][b] = '0;
  end
  for (genvar b = NumMems; b < MaxBanks; b++) begin : g_memory_spare
    assign bank_data[SetCorrected][b] = '0;
    assign bank_data[SetUncorrectable][b] = '0;
  end

  // a read takes the value that the drain writes back to the selected entry after the request
  logic read_pending_q;
  logic [SetWidth-1:0] read_set_q;
  bank_t read_bank_q;
  entry_t read_entry_q;
  logic [PortWidth+ClassWidth-1:0] class_index;
  logic read_match;
  logic read_valid_q;
  counter_t read_data_q;

  assign class_index = {read_port, read_sub};
  assign read_match  = read_pending_q && valid2_q && (pointer2_q == read_entry_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_set_q <= '0;
      read_bank_q <= '0;
      read_entry_q <= '0;
      read_valid_q <= 1'b0;
      read_data_q <= '0;
    end else begin
      read_valid_q <= read_match;
      if (read_match) begin
        read_pending_q <= 1'b0;
        read_data_q <= bank_data[read_set_q][read_bank_q];
      end
      if (read_req) begin
        read_pending_q <= 1'b1;
        read_set_q <= read_set;
        unique case (32'(read_set))
          SetMalformed: begin
            read_bank_q  <= '0;
            read_entry_q <= entry_t'(read_port);
          end
          SetCorrected, SetUncorrectable: begin
            read_bank_q  <= bank_t'(read_sub);
            read_entry_q <= entry_t'(read_port);
          end
          default: begin
            read_bank_q  <= bank_t'(32'(class_index) >> DrainWidth);
            read_entry_q <= entry_t'(class_index);
          end
        endcase
      end
    end
  end

  assign read_valid = read_valid_q;
  assign read_data  = read_data_q;

endmodule
