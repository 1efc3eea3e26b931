module mv_ram_view_tb;

  localparam int Cycles = 20000;
  localparam int Shapes = 9;

  logic clk;
  logic run;
  int unsigned reads[Shapes];
  int unsigned errors[Shapes];

  // the shapes of the large build, and one under the flop limit of each kind
  mv_ram_view_check #(
      .Depth  (2048),
      .Width  (512),
      .OnePort(1'b1)
  ) u_cell_buffer (
      .clk(clk),
      .run(run),
      .reads(reads[0]),
      .errors(errors[0])
  );
  mv_ram_view_check #(
      .Depth  (2048),
      .Width  (16),
      .OnePort(1'b1)
  ) u_next_pointer (
      .clk(clk),
      .run(run),
      .reads(reads[1]),
      .errors(errors[1])
  );
  mv_ram_view_check #(
      .Depth  (2048),
      .Width  (16),
      .OnePort(1'b0)
  ) u_free_list (
      .clk(clk),
      .run(run),
      .reads(reads[2]),
      .errors(errors[2])
  );
  mv_ram_view_check #(
      .Depth  (2048),
      .Width  (3),
      .OnePort(1'b0)
  ) u_class (
      .clk(clk),
      .run(run),
      .reads(reads[3]),
      .errors(errors[3])
  );
  mv_ram_view_check #(
      .Depth  (64),
      .Width  (66),
      .OnePort(1'b0)
  ) u_weight_state (
      .clk(clk),
      .run(run),
      .reads(reads[4]),
      .errors(errors[4])
  );
  mv_ram_view_check #(
      .Depth  (256),
      .Width  (512),
      .OnePort(1'b0)
  ) u_egress_buffer (
      .clk(clk),
      .run(run),
      .reads(reads[5]),
      .errors(errors[5])
  );
  mv_ram_view_check #(
      .Depth  (64),
      .Width  (32),
      .OnePort(1'b1)
  ) u_small_sp (
      .clk(clk),
      .run(run),
      .reads(reads[6]),
      .errors(errors[6])
  );
  mv_ram_view_check #(
      .Depth  (64),
      .Width  (32),
      .OnePort(1'b0)
  ) u_small_1r1w (
      .clk(clk),
      .run(run),
      .reads(reads[7]),
      .errors(errors[7])
  );
  mv_ram_view_check #(
      .Depth  (4096),
      .Width  (32),
      .OnePort(1'b0)
  ) u_group_table (
      .clk(clk),
      .run(run),
      .reads(reads[8]),
      .errors(errors[8])
  );

  initial begin
    int failed;
    clk = 1'b0;
    run = 1'b0;
    repeat (2) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
    run = 1'b1;
    repeat (Cycles) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
    failed = 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      $display("shape %0d: %0d checked reads, %0d mismatches", shape, reads[shape], errors[shape]);
      if (errors[shape] != 0 || reads[shape] < Cycles / 8) failed++;
    end
    if (failed != 0) $fatal(1, "ram views: %0d of %0d shapes failed", failed, Shapes);
    $display("ram views: all %0d shapes passed", Shapes);
    $finish;
  end

endmodule
