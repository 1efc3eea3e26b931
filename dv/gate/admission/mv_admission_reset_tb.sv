`timescale 1ns / 1ps

// the netlist carries no package, so the layout build's figures are parameters here
module mv_admission_reset_tb #(
    parameter int SlotCycles = 8,
    parameter int NumClasses = 8,
    parameter int PtrWidth   = 6,
    parameter int CfgWidth   = 459,
    parameter int NumPorts   = 4
);

  localparam int PhaseWidth = $clog2(SlotCycles);
  localparam int LenWidth = PtrWidth + 1;
  localparam int NumMems = 3;
  localparam int SbeCountWidth = 3;

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [PhaseWidth-1:0] phase;
  logic [15:0] slot_count;
  logic alloc_rsp_valid;
  logic alloc_rsp_ok;
  logic [PtrWidth-1:0] alloc_rsp_ptr;
  logic link_fenced;
  logic link_inject_valid;
  logic link_inject_double;
  logic [NumMems*SbeCountWidth-1:0] err_sbe_count;
  logic err_dbe;
  logic [1:0] err_dbe_mem;
  logic [NumMems-1:0] err_dbe_mask;
  logic [PtrWidth-1:0] err_dbe_addr;
  logic tile_fenced;
  logic [LenWidth-1:0] stats_buf_used;
  logic stats_lossless_drop;
  logic [NumClasses-1:0] xoff;
  logic [NumClasses-1:0] at_limit;

  mv_gate_reset_check #(
      .SlotCycles(SlotCycles),
      .ControlWidth(8 + 2 * NumClasses),
      .Unit("admission"),
      .Outputs     ("alloc_rsp_valid alloc_rsp_ok link_fenced link_inject_valid link_inject_double err_dbe tile_fenced stats_lossless_drop xoff at_limit")
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .slot_start(slot_start),
      .phase(phase),
      .slot_count(slot_count),
      .control({
        alloc_rsp_valid,
        alloc_rsp_ok,
        link_fenced,
        link_inject_valid,
        link_inject_double,
        err_dbe,
        tile_fenced,
        stats_lossless_drop,
        xoff,
        at_limit
      })
  );

  mv_admission_pnr_top u_netlist (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_start         (slot_start),
      .phase              (phase),
      .slot_count         (slot_count),
      .cfg_active         ({CfgWidth{1'b0}}),
      .out_active         ({NumPorts{1'b1}}),
      .alloc_req          (1'b0),
      .alloc_class        (3'd0),
      .alloc_rsp_valid    (alloc_rsp_valid),
      .alloc_rsp_ok       (alloc_rsp_ok),
      .alloc_rsp_ptr      (alloc_rsp_ptr),
      .discard_valid      (1'b0),
      .discard_ptr        ({PtrWidth{1'b0}}),
      .discard_class      (3'd0),
      .init_valid         (1'b0),
      .init_ptr           ({PtrWidth{1'b0}}),
      .init_count         (6'd0),
      .release_valid      (1'b0),
      .release_ptr        ({PtrWidth{1'b0}}),
      .dec_valid          (1'b0),
      .dec_ptr            ({PtrWidth{1'b0}}),
      .dec_count          (6'd0),
      .flush_valid        (1'b0),
      .flush_ptr          ({PtrWidth{1'b0}}),
      .link_sbe_count     ({SbeCountWidth{1'b0}}),
      .link_dbe           (1'b0),
      .link_dbe_addr      ({PtrWidth{1'b0}}),
      .link_fenced        (link_fenced),
      .link_inject_valid  (link_inject_valid),
      .link_inject_double (link_inject_double),
      .err_sbe_count      (err_sbe_count),
      .err_dbe            (err_dbe),
      .err_dbe_mem        (err_dbe_mem),
      .err_dbe_mask       (err_dbe_mask),
      .err_dbe_addr       (err_dbe_addr),
      .inject_valid       (1'b0),
      .inject_mem         (2'd0),
      .inject_double      (1'b0),
      .tile_fenced        (tile_fenced),
      .stats_buf_used     (stats_buf_used),
      .stats_lossless_drop(stats_lossless_drop),
      .xoff               (xoff),
      .at_limit           (at_limit)
  );

endmodule
