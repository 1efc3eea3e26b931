`timescale 1ns / 1ps

// the netlist carries no package, so the layout build's figures are parameters here
module mv_ingress_reset_tb #(
    parameter int SlotCycles = 8,
    parameter int NumPorts   = 4,
    parameter int DataWidth  = 256,
    parameter int PtrWidth   = 6,
    parameter int GroupWidth = 4,
    parameter int CfgWidth   = 459
);

  localparam int PhaseWidth = $clog2(SlotCycles);
  localparam int BeatBytes = DataWidth / 8;
  localparam int Peers = NumPorts - 1;

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [PhaseWidth-1:0] phase;
  logic [15:0] slot_count;
  logic rx_tready;
  logic alloc_req;
  logic [2:0] alloc_class;
  logic discard_valid;
  logic [PtrWidth-1:0] discard_ptr;
  logic [2:0] discard_class;
  logic cbuf_wr_en;
  logic [PhaseWidth-1:0] cbuf_wr_beat;
  logic [PtrWidth-1:0] cbuf_wr_ptr;
  logic [DataWidth-1:0] cbuf_wr_data;
  logic enq_valid;
  logic [PtrWidth-1:0] enq_ptr;
  logic [2:0] enq_class;
  logic [NumPorts-1:0] enq_bitmap;
  logic init_valid;
  logic [PtrWidth-1:0] init_ptr;
  logic [5:0] init_count;
  logic release_valid;
  logic [PtrWidth-1:0] release_ptr;
  logic arrival_valid;
  logic arrival_dropped;
  logic [2:0] arrival_class;
  logic [NumPorts-1:0] arrival_bitmap;
  logic [Peers-1:0] peer_rsp_valid;
  logic [Peers*NumPorts-1:0] peer_rsp_bitmap;
  logic group_rd_valid;
  logic [NumPorts-1:0] group_rd_bitmap;
  logic sweep_done;
  logic stats_malformed;
  logic stats_accepted;
  logic stats_dropped;
  logic [2:0] stats_in_class;

  mv_gate_reset_check #(
      .SlotCycles(SlotCycles),
      .ControlWidth(14 + Peers),
      .Unit("ingress"),
      .Outputs     ("rx_tready alloc_req discard_valid cbuf_wr_en enq_valid init_valid release_valid arrival_valid arrival_dropped peer_rsp_valid group_rd_valid sweep_done stats_malformed stats_accepted stats_dropped")
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .slot_start(slot_start),
      .phase(phase),
      .slot_count(slot_count),
      .control({
        rx_tready,
        alloc_req,
        discard_valid,
        cbuf_wr_en,
        enq_valid,
        init_valid,
        release_valid,
        arrival_valid,
        arrival_dropped,
        peer_rsp_valid,
        group_rd_valid,
        sweep_done,
        stats_malformed,
        stats_accepted,
        stats_dropped
      })
  );

  mv_ingress_pnr_top u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_start       (slot_start),
      .phase            (phase),
      .slot_count       (slot_count),
      .cfg_active       ({CfgWidth{1'b0}}),
      .out_active       ({NumPorts{1'b1}}),
      .rx_tvalid        (1'b0),
      .rx_tready        (rx_tready),
      .rx_tdata         ({DataWidth{1'b0}}),
      .rx_tkeep         ({BeatBytes{1'b0}}),
      .rx_tlast         (1'b0),
      .rx_tuser         (1'b0),
      .alloc_req        (alloc_req),
      .alloc_class      (alloc_class),
      .alloc_rsp_valid  (1'b0),
      .alloc_rsp_ok     (1'b0),
      .alloc_rsp_ptr    ({PtrWidth{1'b0}}),
      .discard_valid    (discard_valid),
      .discard_ptr      (discard_ptr),
      .discard_class    (discard_class),
      .cbuf_wr_en       (cbuf_wr_en),
      .cbuf_wr_beat     (cbuf_wr_beat),
      .cbuf_wr_ptr      (cbuf_wr_ptr),
      .cbuf_wr_data     (cbuf_wr_data),
      .enq_valid        (enq_valid),
      .enq_ptr          (enq_ptr),
      .enq_class        (enq_class),
      .enq_bitmap       (enq_bitmap),
      .init_valid       (init_valid),
      .init_ptr         (init_ptr),
      .init_count       (init_count),
      .release_valid    (release_valid),
      .release_ptr      (release_ptr),
      .arrival_valid    (arrival_valid),
      .arrival_dropped  (arrival_dropped),
      .arrival_class    (arrival_class),
      .arrival_bitmap   (arrival_bitmap),
      .peer_lookup_req  ({Peers{1'b0}}),
      .peer_lookup_group({Peers * GroupWidth{1'b0}}),
      .peer_rsp_valid   (peer_rsp_valid),
      .peer_rsp_bitmap  (peer_rsp_bitmap),
      .group_wr_valid   (1'b0),
      .group_wr_group   ({GroupWidth{1'b0}}),
      .group_wr_bitmap  ({NumPorts{1'b0}}),
      .group_rd_req     (1'b0),
      .group_rd_group   ({GroupWidth{1'b0}}),
      .group_rd_valid   (group_rd_valid),
      .group_rd_bitmap  (group_rd_bitmap),
      .sweep_done       (sweep_done),
      .stats_malformed  (stats_malformed),
      .stats_accepted   (stats_accepted),
      .stats_dropped    (stats_dropped),
      .stats_in_class   (stats_in_class)
  );

endmodule
