module mv_refcount
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      init_valid,
    input ptr_t      init_ptr,
    input refcount_t init_count,

    input logic      dec_valid,
    input ptr_t      dec_ptr,
    input refcount_t dec_count,

    input logic flush_valid,
    input ptr_t flush_ptr,

    input logic inject_arm,
    input logic inject_double,

    // count reached zero
    output logic free_valid,
    output ptr_t free_ptr,

    output logic single_error,
    output logic double_error,
    output ptr_t error_addr,

    output logic underflow,
    output logic flush_overflow
);

  localparam int CodeWidth = mv_secded_pkg::code_width(RefCountWidth);

  typedef logic [CodeWidth-1:0] code_t;

  typedef struct packed {
    logic valid;
    logic dec;
    ptr_t ptr;
    refcount_t amount;
  } op_t;

  typedef struct packed {
    logic valid;
    ptr_t ptr;
    refcount_t count;
  } write_t;

  op_t op_in;
  logic primary;
  logic flush_issue;
  logic held_issue;
  logic flush_held_q;
  ptr_t flush_held_ptr_q;
  op_t stage1_q;
  op_t stage2_q;
  write_t stage3_q;
  write_t written1_q;
  refcount_t written2_count_q;

  code_t read_code;
  refcount_t read_count;
  logic read_single_error;
  logic read_double_error;

  refcount_t stage2_ram_count_q;
  logic stage2_single_error_q;
  logic stage2_double_error_q;
  logic stage2_hit3_q;
  logic stage2_hit1_q;
  logic stage2_hit2_q;

  refcount_t old_count;
  refcount_t new_count;
  logic forwarded;
  logic stage2_single_error;
  logic stage2_double_error;

  logic stage3_free_q;
  logic stage3_underflow_q;
  logic single_error_q;
  logic double_error_q;
  ptr_t error_addr_q;

  logic inject_armed_q;
  logic inject_double_q;
  code_t write_code;
  code_t encoded;

  // A flush decrement that meets a service decrement or an init waits in a
  // one-entry hold and takes the next free cycle. Both decrements then pass
  // the same pipeline in turn, so a cell hit by both is freed exactly once.
  assign primary = dec_valid || init_valid;
  assign held_issue = flush_held_q && !primary;
  assign flush_issue = flush_valid && !primary && !flush_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_held_q <= 1'b0;
    end else begin
      flush_held_q <= (flush_held_q && !held_issue) || (flush_valid && !flush_issue);
    end
  end

  always_ff @(posedge clk) begin
    if (flush_valid && !flush_issue) flush_held_ptr_q <= flush_ptr;
  end

  assign flush_overflow = flush_valid && flush_held_q && !held_issue;

  // stage 0, accept and read
  always_comb begin
    op_in = '0;
    if (dec_valid) begin
      op_in.valid = 1'b1;
      op_in.dec = 1'b1;
      op_in.ptr = dec_ptr;
      op_in.amount = dec_count;
    end else if (init_valid) begin
      op_in.valid = 1'b1;
      op_in.dec = 1'b0;
      op_in.ptr = init_ptr;
      op_in.amount = init_count;
    end else if (held_issue) begin
      op_in.valid = 1'b1;
      op_in.dec = 1'b1;
      op_in.ptr = flush_held_ptr_q;
      op_in.amount = refcount_t'(1);
    end else if (flush_issue) begin
      op_in.valid = 1'b1;
      op_in.dec = 1'b1;
      op_in.ptr = flush_ptr;
      op_in.amount = refcount_t'(1);
    end
  end

  mv_ram_1r1w #(
      .Depth(CellsPerInput),
      .Width(CodeWidth)
  ) u_ram (
      .clk    (clk),
      .wr_en  (stage3_q.valid),
      .wr_addr(stage3_q.ptr),
      .wr_data(write_code),
      .rd_en  (op_in.valid && op_in.dec),
      .rd_addr(op_in.ptr),
      .rd_data(read_code)
  );

  // stage 1, decode and find the writes the read missed
  mv_secded_dec #(
      .DataWidth(RefCountWidth)
  ) u_decoder (
      .code        (read_code),
      .data        (read_count),
      .single_error(read_single_error),
      .double_error(read_double_error)
  );

  // The RAM read of an operation misses the writes of the three operations
  // ahead of it, which sit in stage 3 and the two written registers by the
  // time it reaches stage 2. Compare one stage early to keep stage 2 short.
  always_ff @(posedge clk) begin
    stage2_ram_count_q <= read_count;
    stage2_single_error_q <= read_single_error;
    stage2_double_error_q <= read_double_error;
    stage2_hit3_q <= stage2_q.valid && (stage2_q.ptr == stage1_q.ptr);
    stage2_hit1_q <= stage3_q.valid && (stage3_q.ptr == stage1_q.ptr);
    stage2_hit2_q <= written1_q.valid && (written1_q.ptr == stage1_q.ptr);
  end

  // stage 2, merge
  always_comb begin
    if (stage2_hit3_q) old_count = stage3_q.count;
    else if (stage2_hit1_q) old_count = written1_q.count;
    else if (stage2_hit2_q) old_count = written2_count_q;
    else old_count = stage2_ram_count_q;
    forwarded = stage2_hit3_q || stage2_hit1_q || stage2_hit2_q;
    new_count = stage2_q.dec ? old_count - stage2_q.amount : stage2_q.amount;
    stage2_single_error = stage2_q.valid && stage2_q.dec && !forwarded && stage2_single_error_q;
    stage2_double_error = stage2_q.valid && stage2_q.dec && !forwarded && stage2_double_error_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
      written1_q <= '0;
      written2_count_q <= '0;
      stage3_free_q <= 1'b0;
      stage3_underflow_q <= 1'b0;
      single_error_q <= 1'b0;
      double_error_q <= 1'b0;
    end else begin
      stage1_q <= op_in;
      stage2_q <= stage1_q;
      stage3_q.valid <= stage2_q.valid;
      stage3_q.ptr <= stage2_q.ptr;
      stage3_q.count <= new_count;
      stage3_free_q <= stage2_q.valid && stage2_q.dec && (new_count == '0) && !stage2_double_error;
      stage3_underflow_q <= stage2_q.valid && stage2_q.dec && !stage2_double_error &&
          (old_count < stage2_q.amount);
      written1_q <= stage3_q;
      written2_count_q <= written1_q.count;
      single_error_q <= stage2_single_error;
      double_error_q <= stage2_double_error;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_q.valid) error_addr_q <= stage2_q.ptr;
  end

  // stage 3, encode and write
  mv_secded_enc #(
      .DataWidth(RefCountWidth)
  ) u_encoder (
      .data(stage3_q.count),
      .code(encoded)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_arm) begin
      inject_armed_q  <= 1'b1;
      inject_double_q <= inject_double;
    end else if (stage3_q.valid) begin
      inject_armed_q <= 1'b0;
    end
  end

  always_comb begin
    write_code = encoded;
    if (inject_armed_q) begin
      write_code[0] = ~encoded[0];
      if (inject_double_q) write_code[1] = ~encoded[1];
    end
  end

  assign free_valid = stage3_free_q;
  assign free_ptr = stage3_q.ptr;
  assign single_error = single_error_q;
  assign double_error = double_error_q;
  assign error_addr = error_addr_q;
  assign underflow = stage3_underflow_q;

endmodule
