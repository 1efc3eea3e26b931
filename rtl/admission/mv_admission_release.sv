module mv_admission_release
  import mv_pkg::*;
#(
    parameter int QueueDepth = 4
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

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [LevelWidth-1:0] level_t;

  ptr_t queue_q[QueueDepth];
  index_t head_q;
  index_t tail_q;
  level_t level_q;

  logic both;
  logic queue_push;
  ptr_t first_ptr;
  level_t arrivals;
  logic queue_pop;

  logic lookup_valid_q;
  ptr_t lookup_ptr_q;
  class_t lookup_class;

  logic [SlotCycles-1:0] delay_valid_q;
  ptr_t delay_ptr_q[SlotCycles];

  // free queue, two in and one out per cycle
  assign both = release_valid && zero_valid;
  assign queue_push = release_valid || zero_valid;
  assign first_ptr = zero_valid ? zero_ptr : release_ptr;
  assign arrivals = level_t'(release_valid) + level_t'(zero_valid);
  assign queue_pop = (level_q != '0);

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
    if (queue_push) queue_q[tail_q] <= first_ptr;
    if (both) queue_q[tail_q+index_t'(1)] <= release_ptr;
  end

  assign queue_overflow = (32'(level_q) + 32'(arrivals) - 32'(queue_pop)) > QueueDepth;

  // class lookup
  mv_ram_1r1w #(
      .Depth(CellsPerInput),
      .Width(ClassWidth)
  ) u_class_ram (
      .clk    (clk),
      .wr_en  (class_write),
      .wr_addr(class_write_ptr),
      .wr_data(class_write_class),
      .rd_en  (queue_pop),
      .rd_addr(queue_q[head_q]),
      .rd_data(lookup_class)
  );

  assign class_collision = class_write && queue_pop && (class_write_ptr == queue_q[head_q]);

  always_ff @(posedge clk) begin
    if (!rst_n) lookup_valid_q <= 1'b0;
    else lookup_valid_q <= queue_pop;
  end

  always_ff @(posedge clk) begin
    if (queue_pop) lookup_ptr_q <= queue_q[head_q];
  end

  assign uncount_valid = lookup_valid_q && !fenced;
  assign uncount_class = lookup_class;

  // The cell read of the freeing slot may still be reading the cell, so the
  // pointer waits a full slot before it can be handed out again.
  always_ff @(posedge clk) begin
    if (!rst_n) delay_valid_q <= '0;
    else delay_valid_q <= {delay_valid_q[SlotCycles-2:0], uncount_valid};
  end

  always_ff @(posedge clk) begin
    delay_ptr_q[0] <= lookup_ptr_q;
    for (int stage = 1; stage < SlotCycles; stage++) delay_ptr_q[stage] <= delay_ptr_q[stage-1];
  end

  assign push_valid = delay_valid_q[SlotCycles-1] && !fenced;
  assign push_ptr   = delay_ptr_q[SlotCycles-1];

endmodule
