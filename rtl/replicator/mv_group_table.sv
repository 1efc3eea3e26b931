module mv_group_table
  import mv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mv_group_lookup_if.store lookup,
    mv_group_cfg_if.store group_cfg
);

  localparam int LanesPerCopy = NumPorts / GroupTableCopies;
  localparam int TurnWidth = (LanesPerCopy > 1) ? $clog2(LanesPerCopy) : 1;

  typedef logic [TurnWidth-1:0] turn_t;

  // initial sweep
  logic   sweeping_q;
  group_t sweep_group_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping_q <= 1'b1;
      sweep_group_q <= '0;
    end else if (sweeping_q) begin
      sweep_group_q <= sweep_group_q + group_t'(1);
      if (sweep_group_q == group_t'(NumGroups - 1)) sweeping_q <= 1'b0;
    end
  end

  assign group_cfg.sweep_done = !sweeping_q;

  // A write reaches the memories one cycle after wr_valid. The sweep therefore
  // presents the next group, and the copies hold group 0 from reset, so that
  // the sweep still ends after NumGroups cycles.
  logic next_sweeping;
  logic write_enable;
  group_t write_group;
  port_mask_t write_bitmap;

  assign next_sweeping = sweeping_q && sweep_group_q != group_t'(NumGroups - 1);
  assign write_enable  = next_sweeping || group_cfg.wr_valid;
  assign write_group   = next_sweeping ? sweep_group_q + group_t'(1) : group_cfg.wr_group;
  assign write_bitmap  = next_sweeping ? '0 : group_cfg.wr_bitmap;

  // lane turn, every copy serves lane copy*LanesPerCopy+turn
  turn_t turn_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else if (turn_q == turn_t'(LanesPerCopy - 1)) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + turn_t'(1);
    end
  end

  // waiting lookups
  port_mask_t pending_q;
  group_t pending_group_q[NumPorts];
  port_mask_t served;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q | lookup.req) & ~served;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumPorts; lane++) begin
      if (lookup.req[lane]) pending_group_q[lane] <= lookup.group[lane];
    end
  end

  // lookup copies
  logic [GroupTableCopies-1:0] answer_valid_q;
  turn_t answer_turn_q[GroupTableCopies];
  port_mask_t copy_data[GroupTableCopies];
  port_mask_t copy_served[GroupTableCopies];

  for (genvar copy = 0; copy < GroupTableCopies; copy++) begin : g_copy
    localparam int FirstLane = copy * LanesPerCopy;

    logic   read_enable;
    group_t read_group;

    always_comb begin
      read_enable = 1'b0;
      read_group = '0;
      copy_served[copy] = '0;
      for (int offset = 0; offset < LanesPerCopy; offset++) begin
        if (turn_q == turn_t'(offset)) begin
          read_enable = lookup.req[FirstLane+offset] || pending_q[FirstLane+offset];
          read_group = lookup.req[FirstLane+offset] ? lookup.group[FirstLane+offset]
                                                    : pending_group_q[FirstLane+offset];
          copy_served[copy][FirstLane+offset] = read_enable;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        answer_valid_q[copy] <= 1'b0;
        answer_turn_q[copy]  <= '0;
      end else begin
        answer_valid_q[copy] <= read_enable;
        answer_turn_q[copy]  <= turn_q;
      end
    end

    mv_group_copy u_copy (
        .clk      (clk),
        .rst_n    (rst_n),
        .wr_en    (write_enable),
        .wr_group (write_group),
        .wr_bitmap(write_bitmap),
        .rd_en    (read_enable),
        .rd_group (read_group),
        .rd_bitmap(copy_data[copy])
    );
  end

  always_comb begin
    served = '0;
    for (int copy = 0; copy < GroupTableCopies; copy++) served = served | copy_served[copy];
  end

  always_comb begin
    for (int lane = 0; lane < NumPorts; lane++) begin
      lookup.rsp_valid[lane] = answer_valid_q[lane/LanesPerCopy]
          && (answer_turn_q[lane/LanesPerCopy] == turn_t'(lane % LanesPerCopy));
      lookup.rsp_bitmap[lane] = copy_data[lane/LanesPerCopy];
    end
  end

  // register copy, so that register reads never take a lookup turn
  logic register_read_q;
  port_mask_t register_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      register_read_q <= 1'b0;
    end else begin
      register_read_q <= group_cfg.rd_req;
    end
  end

  mv_group_copy u_register_copy (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (write_enable),
      .wr_group (write_group),
      .wr_bitmap(write_bitmap),
      .rd_en    (group_cfg.rd_req),
      .rd_group (group_cfg.rd_group),
      .rd_bitmap(register_data)
  );

  assign group_cfg.rd_valid  = register_read_q;
  assign group_cfg.rd_bitmap = register_data;

endmodule
