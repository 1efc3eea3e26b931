module mv_admission_release
  import mv_pkg::*;
#(
    parameter int QueueDepth = 8
) (
    input logic clk,
    input logic rst_n,
    input logic fenced,

    // class of every allocated cell
    input logic   class_write,
    input ptr_t   class_write_ptr,
    input class_t class_write_class,

    // freed cells, from a release and from a count reaching zero
    input logic release_valid,
    input ptr_t release_ptr,
    input logic zero_valid,
    input ptr_t zero_ptr,

    // discarded cells, already taken off the class counts
    input logic discard_valid,
    input ptr_t discard_ptr,

    // class use falls
    output logic   uncount_valid,
    output class_t uncount_class,

    // pointer back to the free list, at least SlotCycles after the free
    output logic push_valid,
    output ptr_t push_ptr,

    output logic queue_overflow,
    output logic class_collision
);

  localparam int IndexWidth = $clog2(QueueDepth);
  localparam int LevelWidth = $clog2(QueueDepth + 1);
  localparam int Sources = 3;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [LevelWidth-1:0] level_t;

  typedef struct packed {
    ptr_t ptr;
    logic counted;
  } entry_t;

  entry_t queue_q[QueueDepth];
  index_t head_q;
  index_t tail_q;
  level_t level_q;

  logic arrive_valid[Sources];
  entry_t arrive_entry[Sources];
  index_t arrive_offset[Sources];
  level_t arrivals;
  logic queue_pop;
  entry_t head_entry;

  logic lookup_valid_q;
  logic lookup_counted_q;
  ptr_t lookup_ptr_q;
  class_t lookup_class;
  logic lookup_pass;

  logic [SlotCycles-1:0] delay_valid_q;
  ptr_t delay_ptr_q[SlotCycles];

  // free queue, three in and one out per cycle
  assign arrive_valid[0] = zero_valid;
  assign arrive_entry[0] = '{ptr: zero_ptr, counted: 1'b0};
  assign arrive_valid[1] = release_valid;
  assign arrive_entry[1] = '{ptr: release_ptr, counted: 1'b0};
  assign arrive_valid[2] = discard_valid;
  assign arrive_entry[2] = '{ptr: discard_ptr, counted: 1'b1};

  always_comb begin
    arrive_offset[0] = '0;
    for (int source = 1; source < Sources; source++) begin
      arrive_offset[source] = arrive_offset[source-1] + index_t'(arrive_valid[source-1]);
    end
    arrivals = level_t'(arrive_offset[Sources-1]) + level_t'(arrive_valid[Sources-1]);
  end

  assign queue_pop  = (level_q != '0);
  assign head_entry = queue_q[head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
    end else begin
      tail_q <= tail_q + index_t'(arrivals);
      if (queue_pop) head_q <= head_q + index_t'(1);
      level_q <= level_q + arrivals - level_t'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < Sources; source++) begin
      if (arrive_valid[source]) queue_q[tail_q+arrive_offset[source]] <= arrive_entry[source];
    end
  end

  assign queue_overflow = (32'(level_q) + 32'(arrivals) - 32'(queue_pop)) > QueueDepth;

  // class lookup, skipped for a discard
  mv_ram_1r1w #(
      .Depth(CellsPerInput),
      .Width(ClassWidth)
  ) u_class_ram (
      .clk    (clk),
      .wr_en  (class_write),
      .wr_addr(class_write_ptr),
      .wr_data(class_write_class),
      .rd_en  (queue_pop && !head_entry.counted),
      .rd_addr(head_entry.ptr),
      .rd_data(lookup_class)
  );

  assign class_collision = class_write && queue_pop && !head_entry.counted
      && (class_write_ptr == head_entry.ptr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_q   <= 1'b0;
      lookup_counted_q <= 1'b0;
    end else begin
      lookup_valid_q   <= queue_pop;
      lookup_counted_q <= head_entry.counted;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) lookup_ptr_q <= head_entry.ptr;
  end

  assign lookup_pass   = lookup_valid_q && !fenced;
  assign uncount_valid = lookup_pass && !lookup_counted_q;
  assign uncount_class = lookup_class;

  // The cell read of the freeing slot may still be reading a freed cell, and
  // the ingress may still be writing the last beats of a discarded one, so the
  // pointer waits a full slot before it can be handed out again.
  always_ff @(posedge clk) begin
    if (!rst_n) delay_valid_q <= '0;
    else delay_valid_q <= {delay_valid_q[SlotCycles-2:0], lookup_pass};
  end

  always_ff @(posedge clk) begin
    delay_ptr_q[0] <= lookup_ptr_q;
    for (int stage = 1; stage < SlotCycles; stage++) delay_ptr_q[stage] <= delay_ptr_q[stage-1];
  end

  assign push_valid = delay_valid_q[SlotCycles-1] && !fenced;
  assign push_ptr   = delay_ptr_q[SlotCycles-1];

endmodule
