`timescale 1ns / 1ps

// the netlist carries no package, so the layout build's figures are parameters here
module mv_voq_reset_tb #(
    parameter int SlotCycles = 8,
    parameter int NumPorts   = 4,
    parameter int NumClasses = 8,
    parameter int PtrWidth   = 6,
    parameter int KeyWidth   = 19,
    parameter int CfgWidth   = 459
);

  localparam int PhaseWidth = $clog2(SlotCycles);
  localparam int PortWidth = $clog2(NumPorts);
  localparam int LenWidth = PtrWidth + 1;
  localparam int Queues = NumPorts * NumClasses;

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [PhaseWidth-1:0] phase;
  logic [15:0] slot_count;
  logic dec_valid;
  logic [PtrWidth-1:0] dec_ptr;
  logic [5:0] dec_count;
  logic flush_valid;
  logic [PtrWidth-1:0] flush_ptr;
  logic [Queues*LenWidth-1:0] class_len;
  logic [Queues-1:0] head_change;
  logic [NumPorts*LenWidth-1:0] voq_len;
  logic [NumPorts-1:0] ext_cand;
  logic read_valid;
  logic [PtrWidth-1:0] read_ptr;
  logic [NumPorts-1:0] read_mark;
  logic [2:0] link_sbe_count;
  logic link_dbe;
  logic [PtrWidth-1:0] link_dbe_addr;
  logic [NumPorts-1:0] tile_busy;
  logic stats_flushed;
  logic [2:0] stats_flush_class;
  logic [LenWidth-1:0] stats_flush_count;

  // the queue lengths are the scheduler's requests, so they count as control
  mv_gate_reset_check #(
      .SlotCycles(SlotCycles),
      .ControlWidth(5 + Queues + 3 * NumPorts + NumPorts * LenWidth),
      .Unit("queue manager"),
      .Outputs     ("dec_valid flush_valid read_valid link_dbe stats_flushed head_change ext_cand tile_busy voq_len read_mark")
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .slot_start(slot_start),
      .phase(phase),
      .slot_count(slot_count),
      .control({
        dec_valid,
        flush_valid,
        read_valid,
        link_dbe,
        stats_flushed,
        head_change,
        ext_cand,
        tile_busy,
        voq_len,
        read_mark
      })
  );

  mv_voq_pnr_top u_netlist (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_start        (slot_start),
      .phase             (phase),
      .slot_count        (slot_count),
      .cfg_active        ({CfgWidth{1'b0}}),
      .out_active        ({NumPorts{1'b1}}),
      .enq_valid         (1'b0),
      .enq_ptr           ({PtrWidth{1'b0}}),
      .enq_class         (3'd0),
      .enq_bitmap        ({NumPorts{1'b0}}),
      .dec_valid         (dec_valid),
      .dec_ptr           (dec_ptr),
      .dec_count         (dec_count),
      .flush_valid       (flush_valid),
      .flush_ptr         (flush_ptr),
      .class_len         (class_len),
      .head_change       (head_change),
      .class_key         ({Queues * KeyWidth{1'b0}}),
      .voq_len           (voq_len),
      .ext_cand          (ext_cand),
      .match_valid       (1'b0),
      .match_out         ({PortWidth{1'b0}}),
      .commit_valid      (1'b0),
      .commit_bitmap     ({NumPorts{1'b0}}),
      .read_valid        (read_valid),
      .read_ptr          (read_ptr),
      .read_mark         (read_mark),
      .link_sbe_count    (link_sbe_count),
      .link_dbe          (link_dbe),
      .link_dbe_addr     (link_dbe_addr),
      .link_fenced       (1'b0),
      .link_inject_valid (1'b0),
      .link_inject_double(1'b0),
      .flushing          ({NumPorts{1'b0}}),
      .tile_busy         (tile_busy),
      .stats_flushed     (stats_flushed),
      .stats_flush_class (stats_flush_class),
      .stats_flush_count (stats_flush_count),
      .at_limit          ({NumClasses{1'b0}})
  );

endmodule
