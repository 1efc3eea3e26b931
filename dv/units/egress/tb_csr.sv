module tb_csr;
  import mv_pkg::*;

  localparam int Seed = 11;
  localparam int SweepCycles = 40;

  // addresses and limits from the register table
  localparam logic [11:0] AddrCtrl = 12'h010;
  localparam logic [11:0] AddrStatus = 12'h014;
  localparam logic [11:0] AddrIntStatus = 12'h018;
  localparam logic [11:0] AddrIntEnable = 12'h01C;
  localparam logic [11:0] AddrLossless = 12'h028;
  localparam logic [11:0] AddrReservedMin = 12'h040;
  localparam logic [11:0] AddrDrrQuantum = 12'h060;
  localparam logic [11:0] AddrEccCorrected = 12'h098;
  localparam logic [11:0] AddrOutActive = 12'h0C0;
  localparam logic [11:0] AddrFlushBusy = 12'h0C4;
  localparam logic [11:0] AddrStatSelect = 12'h0D0;
  localparam logic [11:0] AddrStatLow = 12'h0D4;
  localparam logic [11:0] AddrStatHigh = 12'h0D8;
  localparam logic [11:0] AddrMarkEnable = 12'h0E0;
  localparam logic [11:0] AddrEgressMark = 12'h0E4;
  localparam logic [11:0] AddrBufUsed = 12'h100;
  localparam logic [11:0] AddrMarkCfg = 12'h180;
  localparam logic [31:0] MarkCfgReset = 32'h0004_0010;
  localparam logic [31:0] MarkCfgMask = 32'h0F0F_0FFF;
  localparam int MarkSpanLimit = 12;
  localparam int StatReadLimit = 64;
  localparam int StatAgeSlots = 16;

  // build values from the build table
`ifdef MV_BUILD_LARGE
  localparam int BuildN = 32, BuildS = 4, BuildC = 2048, BuildG = 4096, BuildE = 64, BuildL = 5;
`elsif MV_BUILD_FORMAL
  localparam int BuildN = 4, BuildS = 8, BuildC = 16, BuildG = 16, BuildE = 8, BuildL = 3;
`else
  localparam int BuildN = 8, BuildS = 8, BuildC = 1024, BuildG = 1024, BuildE = 64, BuildL = 3;
`endif
  localparam logic [31:0] PortMask = (BuildN == 32) ? 32'hFFFF_FFFF : (32'd1 << BuildN) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  mv_slot_if slot ();
  mv_cfg_if cfg ();
  mv_group_cfg_if group_cfg ();
  mv_err_if err ();
  mv_stats_if stats ();
  mv_flush_if flush ();

  // outputs in service follow the enables, flush state is driven by the tests
  assign cfg.out_active = cfg.active.out_enable;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  mv_slot_timer u_slot_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.timer)
  );

  mv_csr dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot.unit),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .cfg      (cfg.csr),
      .group_cfg(group_cfg.store),
      .err      (err.admission),
      .stats    (stats.csr),
      .flush    (flush.csr),
      .irq      (irq)
  );

  int errors = 0;
  bit done = 1'b0;
  longint cycle = 0;

  task automatic fail(string text);
    $display("ERROR: cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // group table stand-in with a sweep and a read answer 2 to 7 cycles after the request
  logic [31:0] group_table[int];
  int sweep_count = 0;
  bit sweep_release = 0;
  int read_delay = -1;
  int read_group;
  int group_writes = 0;

  initial begin
    group_cfg.sweep_done = 1'b0;
    group_cfg.rd_valid   = 1'b0;
    group_cfg.rd_bitmap  = '0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      sweep_count <= 0;
      group_cfg.sweep_done <= 1'b0;
    end else begin
      if (sweep_release) sweep_count <= sweep_count + 1;
      if (sweep_count == SweepCycles) group_cfg.sweep_done <= 1'b1;
      group_cfg.rd_valid <= 1'b0;
      if (group_cfg.wr_valid) begin
        if (!group_cfg.sweep_done) fail("group write before the sweep ended");
        group_table[int'(group_cfg.wr_group)] = 32'(group_cfg.wr_bitmap);
        group_writes++;
      end
      if (group_cfg.rd_req) begin
        if (!group_cfg.sweep_done) fail("group read before the sweep ended");
        read_delay <= $urandom_range(0, 5);
        read_group <= int'(group_cfg.rd_group);
      end else if (read_delay == 0) begin
        group_cfg.rd_valid <= 1'b1;
        group_cfg.rd_bitmap <= group_table.exists(
            read_group
        ) ? port_mask_t'(group_table[read_group]) : '0;
        read_delay <= -1;
      end else if (read_delay > 0) begin
        read_delay <= read_delay - 1;
      end
    end
  end

  // error, flush and occupancy inputs
  task automatic set_sbe(input port_mask_t bits);
    for (int i = 0; i < NumPorts; i++) begin
      for (int m = 0; m < NumMems; m++) err.sbe_count[i][m] = '0;
      err.sbe_count[i][0] = sbe_count_t'(bits[i]);
    end
  endtask

  // the memory that ECC_FIRST records among those of one input
  function automatic mem_id_t first_mem(mem_mask_t mask);
    if (mask[MemFreeList]) return MemFreeList;
    if (mask[MemRefCount]) return MemRefCount;
    return MemNextPtr;
  endfunction

  task automatic clear_events();
    set_sbe('0);
    err.dbe = '0;
    stats.malformed = '0;
    stats.accepted = '0;
    stats.dropped = '0;
    stats.flushed = '0;
    stats.lossless_drop = '0;
    stats.served = '0;
    stats.discarded = '0;
    stats.marked = '0;
    flush.done = '0;
    for (int i = 0; i < NumPorts; i++) begin
      err.dbe_mem[i] = '0;
      err.dbe_mask[i] = '0;
      stats.in_class[i] = '0;
      stats.out_class[i] = '0;
      stats.flush_class[i] = '0;
      stats.flush_count[i] = '0;
      stats.discard_class[i] = '0;
      stats.mark_class[i] = '0;
    end
  endtask

  initial begin
    clear_events();
    flush.flushing = '0;
    for (int i = 0; i < NumPorts; i++) begin
      err.dbe_addr[i]   = '0;
      stats.buf_used[i] = '0;
    end
  end

  // event traffic: random, every source in every cycle, or one flushed counter
  typedef enum {
    TrafficOff,
    TrafficRandom,
    TrafficFull,
    TrafficOneFlush
  } traffic_e;

  localparam int NumSets = 9;
  localparam int OnePort = 1;
  localparam int OneClass = 3;
  localparam int OneEntry = OnePort * NumClasses + OneClass;

  traffic_e traffic = TrafficOff;
  traffic_e traffic_last = TrafficOff;

  always @(negedge clk) begin
    if (traffic == TrafficRandom || traffic == TrafficFull) begin
      bit full;
      full = (traffic == TrafficFull);
      for (int p = 0; p < NumPorts; p++) begin
        stats.accepted[p] = full || ($urandom_range(0, 1) == 1);
        stats.dropped[p] = full || ($urandom_range(0, 2) == 0);
        stats.in_class[p] = class_t'($urandom);
        stats.flushed[p] = full || ($urandom_range(0, 3) == 0);
        stats.flush_class[p] = class_t'($urandom);
        stats.flush_count[p] = full ? '1 : len_t'($urandom);
        stats.malformed[p] = full || ($urandom_range(0, 3) == 0);
        stats.lossless_drop[p] = full || ($urandom_range(0, 7) == 0);
        stats.served[p] = full || ($urandom_range(0, 1) == 1);
        stats.out_class[p] = class_t'($urandom);
        stats.discarded[p] = full || ($urandom_range(0, 3) == 0);
        stats.discard_class[p] = class_t'($urandom);
        // a marked copy is a served copy of the same class
        stats.marked[p] = stats.served[p] && (full || ($urandom_range(0, 2) == 0));
        stats.mark_class[p] = stats.out_class[p];
        for (int m = 0; m < NumMems; m++) begin
          err.sbe_count[p][m] = full ?
              '1 : (($urandom_range(0, 3) == 0) ? sbe_count_t'($urandom) : '0);
        end
        err.dbe[p] = full || ($urandom_range(0, 7) == 0);
        err.dbe_mask[p] = !err.dbe[p] ? '0 :
            full ? '1 : mem_mask_t'($urandom_range(1, (1 << NumMems) - 1));
        err.dbe_mem[p] = first_mem(err.dbe_mask[p]);
      end
      flush.done = full ? '1 : port_mask_t'({$urandom, $urandom} & {$urandom, $urandom});
    end else if (traffic == TrafficOneFlush) begin
      clear_events();
      stats.flushed[OnePort] = 1'b1;
      stats.flush_class[OnePort] = class_t'(OneClass);
      stats.flush_count[OnePort] = len_t'($urandom_range(1, 3));
    end else if (traffic_last != TrafficOff) begin
      clear_events();
    end
    traffic_last = traffic;
  end

  // the testbench's own tally of every counter and of ECC_CORRECTED
  localparam longint unsigned CounterMask = (64'd1 << CounterWidth) - 1;

  longint unsigned tally[NumSets][NumPorts][NumClasses];
  longint unsigned corrected_tally = 0;
  bit tally_on = 1'b1;

  task automatic zero_tally();
    for (int set = 0; set < NumSets; set++)
      for (int p = 0; p < NumPorts; p++) for (int c = 0; c < NumClasses; c++) tally[set][p][c] = 0;
  endtask

  initial zero_tally();

  always @(posedge clk) begin
    if (!rst_n) begin
      zero_tally();
      corrected_tally = 0;
    end else if (tally_on) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (stats.accepted[p]) tally[0][p][stats.in_class[p]]++;
        if (stats.dropped[p]) tally[1][p][stats.in_class[p]]++;
        if (stats.flushed[p]) tally[2][p][stats.flush_class[p]] += stats.flush_count[p];
        if (stats.malformed[p]) tally[3][p][0]++;
        if (stats.served[p]) tally[4][p][stats.out_class[p]]++;
        if (stats.discarded[p]) tally[5][p][stats.discard_class[p]]++;
        if (stats.marked[p]) tally[8][p][stats.mark_class[p]]++;
        for (int m = 0; m < NumMems; m++) begin
          tally[6][p][m] += err.sbe_count[p][m];
          corrected_tally += err.sbe_count[p][m];
        end
        for (int m = 0; m < NumMems; m++) if (err.dbe_mask[p][m]) tally[7][p][m]++;
      end
      if (corrected_tally > 64'hFFFF_FFFF) corrected_tally = 64'hFFFF_FFFF;
    end
  end

  int inject_pulses = 0;
  logic [31:0] inject_seen;

  always @(posedge clk) begin
    if (rst_n && err.inject_valid) begin
      inject_pulses++;
      inject_seen = {11'd0, 5'(err.inject_input), 6'd0, err.inject_mem, 7'd0, err.inject_double};
    end
  end

  // apb master; waits counts the access cycles before the one with pready
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit error, output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 1000) begin
        fail($sformatf("no pready for address %03h", addr));
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  int stat_waits_max = 0;

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, output bit error);
    int waits;
    apb(0, addr, 0, data, error, waits);
    if (addr == AddrStatLow) begin
      if (waits > stat_waits_max) stat_waits_max = waits;
      if (waits < 1 || waits > StatReadLimit)
        fail($sformatf("read of STAT_LOW took %0d wait cycles", waits));
    end else if (addr != 12'h084 && waits != 1) begin
      fail($sformatf("read of %03h took %0d wait cycles", addr, waits));
    end
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    int waits;
    apb(1, addr, data, unused, error, waits);
    if (addr != 12'h084 && waits != 1)
      fail($sformatf("write of %03h took %0d wait cycles", addr, waits));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] want,
                             input bit want_error);
    logic [31:0] got;
    bit error;
    reg_read(addr, got, error);
    if (got !== want || error !== want_error)
      fail($sformatf(
           "read %03h: %08h err %0d, expected %08h err %0d", addr, got, error, want, want_error));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                              input bit want_error);
    bit error;
    reg_write(addr, data, error);
    if (error !== want_error)
      fail($sformatf("write %03h: err %0d, expected %0d", addr, error, want_error));
  endtask


  // register table
  typedef enum {
    Ro,
    Rw,
    Shadow,
    W1c,
    Wo
  } access_e;

  typedef struct {
    logic [11:0] addr;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  reg_t regs[$];

  function automatic void add(logic [11:0] addr, access_e access, logic [31:0] reset,
                              logic [31:0] mask);
    reg_t entry;
    entry.addr   = addr;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    regs.push_back(entry);
  endfunction

  function automatic void build_table();
    add(12'h000, Ro, 32'h4D56_5130, '0);
    add(12'h004, Ro, BuildN | (BuildS << 8) | (BuildC << 16), '0);
    add(12'h008, Ro, BuildG | (BuildE << 16) | (BuildL << 24), '0);
    add(AddrCtrl, Rw, 0, '0);
    add(AddrStatus, Ro, 0, '0);
    add(AddrIntStatus, W1c, 0, '0);
    add(AddrIntEnable, Rw, 0, 32'h1F);
    add(12'h020, Shadow, PortMask, PortMask);
    add(12'h024, Shadow, 32'h00FA_C688, 32'h00FF_FFFF);
    add(AddrLossless, Shadow, 0, 32'hFF);
    add(12'h02C, Shadow, 32'h0040_008C, 32'hFFFF_01FF);
    add(12'h030, Shadow, 512, 32'hFFFF);
    add(12'h034, Shadow, 8, 32'hFFF);
    add(12'h038, Shadow, 32'h6666_6666, 32'hFFFF_FFFF);
    for (int c = 0; c < 8; c++) add(AddrReservedMin + 12'(4 * c), Shadow, BuildC / 64, 32'hFFF);
    for (int c = 0; c < 8; c++) add(AddrDrrQuantum + 12'(4 * c), Shadow, 256, 32'hFFF);
    add(12'h080, Rw, 0, 32'hFFF);
    add(12'h090, Ro, 0, '0);
    add(12'h094, Ro, 0, '0);
    add(AddrEccCorrected, Ro, 0, '0);
    add(12'h09C, Wo, 0, '0);
    for (int c = 0; c < 8; c++) add(12'h0A0 + 12'(4 * c), Shadow, BuildC / 64, 32'hFFF);
    add(AddrOutActive, Ro, PortMask, '0);
    add(AddrFlushBusy, Ro, 0, '0);
    add(AddrStatSelect, Rw, 0, 32'h0007_1F0F);
    add(AddrStatLow, Ro, 0, '0);
    add(AddrStatHigh, Ro, 0, '0);
    add(AddrMarkEnable, Shadow, 0, 32'hFF);
    add(AddrEgressMark, Shadow, 0, 32'h7F);
    for (int i = 0; i < BuildN; i++) add(AddrBufUsed + 12'(4 * i), Ro, 0, '0);
    for (int c = 0; c < 8; c++) add(AddrMarkCfg + 12'(4 * c), Shadow, MarkCfgReset, MarkCfgMask);
  endfunction

  // expected active set from register values
  typedef struct {
    logic [31:0] out_enable;
    logic [31:0] tiers;
    logic [31:0] lossless;
    logic [31:0] rate;
    logic [31:0] age;
    logic [31:0] xon;
    logic [31:0] alpha;
    logic [31:0] reserved[8];
    logic [31:0] quantum[8];
    logic [31:0] headroom[8];
    logic [31:0] mark_enable;
    logic [31:0] egress_mark;
    logic [31:0] mark_cfg[8];
  } reg_values_t;

  // cell-count fields above 2C - 1 take effect as 2C - 1
  function automatic len_t clip(logic [31:0] value);
    int limit;
    limit = 2 * BuildC - 1;
    return (value > limit) ? len_t'(limit) : len_t'(value);
  endfunction

  function automatic logic [3:0] clip_span(logic [3:0] value);
    return (value > MarkSpanLimit) ? 4'(MarkSpanLimit) : value;
  endfunction

  function automatic cfg_t expected_cfg(reg_values_t values);
    cfg_t want;
    want.out_enable = port_mask_t'(values.out_enable);
    for (int c = 0; c < 8; c++) begin
      want.class_tier[c] = values.tiers[3*c+:3];
      want.drr_quantum[c] = QuantumWidth'(values.quantum[c]);
      want.reserved_min[c] = clip(values.reserved[c]);
      want.headroom[c] = clip(values.headroom[c]);
      want.alpha[c] = values.alpha[4*c+:4];
      want.mark_min[c] = clip(32'(values.mark_cfg[c][11:0]));
      want.mark_span[c] = clip_span(values.mark_cfg[c][19:16]);
      want.mark_pexp[c] = values.mark_cfg[c][27:24];
    end
    want.lossless = values.lossless[7:0];
    want.rate_shift = values.rate[3:0];
    want.length_ceiling = values.rate[8:4];
    want.rate_floor = values.rate[31:16];
    want.age_limit = values.age[15:0];
    want.xon_hysteresis = clip(values.xon);
    want.mark_enable = values.mark_enable[7:0];
    want.egress_mark = values.egress_mark[6:0];
    return want;
  endfunction

  function automatic reg_values_t reset_values();
    reg_values_t values;
    values.out_enable = PortMask;
    values.tiers = 32'h00FA_C688;
    values.lossless = 0;
    values.rate = 32'h0040_008C;
    values.age = 512;
    values.xon = 8;
    values.alpha = 32'h6666_6666;
    for (int c = 0; c < 8; c++) begin
      values.reserved[c] = BuildC / 64;
      values.quantum[c]  = 256;
      values.headroom[c] = BuildC / 64;
      values.mark_cfg[c] = MarkCfgReset;
    end
    values.mark_enable = 0;
    values.egress_mark = 0;
    return values;
  endfunction

  task automatic write_values(reg_values_t values);
    expect_write(12'h020, values.out_enable, 0);
    expect_write(12'h024, values.tiers, 0);
    expect_write(AddrLossless, values.lossless, 0);
    expect_write(12'h02C, values.rate, 0);
    expect_write(12'h030, values.age, 0);
    expect_write(12'h034, values.xon, 0);
    expect_write(12'h038, values.alpha, 0);
    for (int c = 0; c < 8; c++) begin
      expect_write(AddrReservedMin + 12'(4 * c), values.reserved[c], 0);
      expect_write(AddrDrrQuantum + 12'(4 * c), values.quantum[c], 0);
      expect_write(12'h0A0 + 12'(4 * c), values.headroom[c], 0);
      expect_write(AddrMarkCfg + 12'(4 * c), values.mark_cfg[c], 0);
    end
    expect_write(AddrMarkEnable, values.mark_enable, 0);
    expect_write(AddrEgressMark, values.egress_mark, 0);
  endtask

  // active set changes only in a cycle that starts a slot
  cfg_t active_q;
  int active_changes = 0;
  longint active_change_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cfg.active !== active_q) begin
        active_changes++;
        active_change_cycle = cycle;
        if (!slot.slot_start) fail("active set changed outside a slot start");
      end
    end
    active_q <= cfg.active;
  end

  // falling edges with pready high and the slot phase in them
  longint fall_count = 0;
  longint ready_falls[$];
  int ready_phases[$];

  always @(negedge clk) begin
    fall_count++;
    if (pready) begin
      ready_falls.push_back(fall_count);
      ready_phases.push_back(int'(slot.phase));
    end
  end

  // reference of the reserve rule: shadow and active marks, the pending apply,
  // and the outcome of every access as the specification gives it
  bit rule_model_on = 1'b0;
  logic [7:0] model_lossless;
  logic [11:0] model_reserved[8];
  logic [7:0] model_active_lossless;
  logic [11:0] model_active_reserved[8];
  bit model_pending;
  bit model_refused;
  bit model_read_pending;
  longint model_access_cycle;
  longint model_copy_cycle;
  longint rule_cycle = 0;
  bit penable_last = 1'b0;

  function automatic bit breaks_reserve(logic [7:0] lossless, logic [11:0] reserved[8]);
    for (int c = 0; c < 8; c++) if (lossless[c] && reserved[c] == 0) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rule_model_on) begin
      bit copy;
      bit pending_next;
      for (int c = 0; c < 8; c++) begin
        len_t reserved;
        reserved = clip(32'(model_active_reserved[c]));
        if (cfg.active.lossless[c] !== model_active_lossless[c] ||
            cfg.active.reserved_min[c] !== reserved)
          fail($sformatf("active class %0d differs from the reserve rule model", c));
      end

      // the copy takes the shadows before a write in the same cycle
      copy = model_pending && slot.phase == phase_t'(BuildS - 1);
      if (copy) begin
        model_active_lossless = model_lossless;
        model_active_reserved = model_reserved;
        model_copy_cycle = rule_cycle;
      end
      pending_next = model_pending && !copy;

      if (psel && penable && !penable_last) begin
        model_access_cycle = rule_cycle;
        model_read_pending = model_pending;
        model_refused = 1'b0;
        if (pwrite && paddr == AddrCtrl && pwdata[0]) begin
          model_refused = breaks_reserve(model_lossless, model_reserved);
          if (!model_refused && !copy) pending_next = 1'b1;
        end else if (pwrite && (paddr == AddrLossless ||
                                (paddr >= AddrReservedMin && paddr < AddrReservedMin + 12'h20 &&
                                 paddr[1:0] == 2'b00))) begin
          logic [ 7:0] lossless_after;
          logic [11:0] reserved_after [8];
          lossless_after = model_lossless;
          reserved_after = model_reserved;
          if (paddr == AddrLossless) lossless_after = pwdata[7:0];
          else reserved_after[(paddr-AddrReservedMin)>>2] = pwdata[11:0];
          model_refused = model_pending && breaks_reserve(lossless_after, reserved_after);
          if (!model_refused) begin
            model_lossless = lossless_after;
            model_reserved = reserved_after;
          end
        end
      end
      model_pending = pending_next;
    end
    penable_last = penable;
    rule_cycle++;
  end

  // counters
  function automatic logic [31:0] select_value(int set, int port, int sub);
    return 32'(set) | (32'(port) << 8) | (32'(sub) << 16);
  endfunction

  task automatic read_counter(input int set, input int port, input int sub,
                              output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    bit error;
    expect_write(AddrStatSelect, select_value(set, port, sub), 0);
    reg_read(AddrStatLow, low, error);
    if (error) fail("STAT_LOW read returned pslverr");
    reg_read(AddrStatHigh, high, error);
    if (error) fail("STAT_HIGH read returned pslverr");
    if (high[31:16] != 0) fail($sformatf("STAT_HIGH %08h has bits above 15", high));
    value = {high[15:0], low};
  endtask

  function automatic int subs_of(int set);
    if (set == 3) return 1;
    if (set == 6 || set == 7) return NumMems;
    return NumClasses;
  endfunction

  // every counter against the tally, with traffic stopped
  task automatic check_counters(string label);
    int mismatches;
    int reads;
    mismatches = 0;
    reads = 0;
    for (int set = 0; set < NumSets; set++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int sub = 0; sub < subs_of(set); sub++) begin
          longint unsigned got;
          longint unsigned want;
          int select_sub;
          // the class field of the malformed set is ignored
          select_sub = (set == 3) ? $urandom_range(0, 7) : sub;
          read_counter(set, p, select_sub, got);
          want = tally[set][p][sub] & CounterMask;
          reads++;
          if (got !== want) begin
            mismatches++;
            if (mismatches <= 8)
              fail($sformatf(
                   "%s: counter set %0d port %0d sub %0d read %0d, tally %0d",
                   label,
                   set,
                   p,
                   sub,
                   got,
                   want
                   ));
          end
        end
      end
    end
    if (mismatches > 8) fail($sformatf("%s: %0d counters of %0d differ", label, mismatches, reads));
    $display("[tb_csr] %s: %0d counters read, %0d differ", label, reads, mismatches);
  endtask

  task automatic quiet_slots(int slots);
    traffic = TrafficOff;
    repeat (slots * BuildS) @(negedge clk);
  endtask

  // write a counter word behind the drain, in a cycle after its write-back
  task automatic preload_one(longint unsigned value);
    do @(negedge clk); while (dut.u_stats.pointer2_q != 5'(OneEntry % 32) || !dut.u_stats.valid2_q);
    @(negedge clk);
    dut.u_stats.g_class_bank[0].u_flushed.u_counters.mem[OneEntry%32] = value[CounterWidth-1:0];
    tally[2][OnePort][OneClass] = value;
  endtask

  logic [31:0] data;
  bit error;

  initial begin
    reg_values_t values;
    void'($urandom(Seed));
    build_table();

    // outputs low in reset
    repeat (5) begin
      @(negedge clk);
      if (pready !== 1'b0 || irq !== 1'b0) fail("pready or irq high in reset");
    end
    psel = 1'b1;
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("pready high in reset during an access");
    end
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);

    // reset values
    if (cfg.active !== expected_cfg(reset_values())) fail("active set after reset");
    foreach (regs[k]) expect_read(regs[k].addr, regs[k].reset, 0);

    // unmapped addresses
    begin
      logic [11:0] holes[$];
      holes = '{
          12'h00C,
          12'h03C,
          12'h088,
          12'h08C,
          12'h0C8,
          12'h0CC,
          12'h0DC,
          12'h0E8,
          12'h0FC,
          12'h1A0,
          12'h1FC,
          12'h0E2,
          12'h182,
          12'hFFC,
          12'h001,
          12'h022,
          12'h0D2
      };
      if (BuildN < 32) holes.push_back(AddrBufUsed + 12'(4 * BuildN));
      foreach (holes[k]) begin
        expect_read(holes[k], 0, 1);
        expect_write(holes[k], 32'hFFFF_FFFF, 1);
      end
    end

    // read-only registers refuse writes and keep their value
    foreach (regs[k]) begin
      if (regs[k].access == Ro) begin
        expect_write(regs[k].addr, 32'hFFFF_FFFF, 1);
        expect_read(regs[k].addr, regs[k].reset, 0);
      end
    end

    // write-only register reads as zero
    expect_read(12'h09C, 0, 0);

    // read-write and shadow fields, a zero quantum is refused and changes nothing
    foreach (regs[k]) begin
      if (regs[k].access == Rw || regs[k].access == Shadow) begin
        logic [31:0] pattern;
        bit quantum;
        if (regs[k].addr == AddrCtrl) continue;
        quantum = (regs[k].addr >= AddrDrrQuantum && regs[k].addr < AddrDrrQuantum + 12'h20);
        pattern = $urandom;
        expect_write(regs[k].addr, 32'hFFFF_FFFF, 0);
        expect_read(regs[k].addr, regs[k].mask, 0);
        expect_write(regs[k].addr, 0, quantum);
        expect_read(regs[k].addr, quantum ? regs[k].mask : 0, 0);
        if (quantum) begin
          expect_write(regs[k].addr, 32'hFFFF_F000, 1);
          expect_read(regs[k].addr, regs[k].mask, 0);
        end
        expect_write(regs[k].addr, pattern, quantum && ((pattern & regs[k].mask) == 0));
        if (!(quantum && ((pattern & regs[k].mask) == 0)))
          expect_read(regs[k].addr, pattern & regs[k].mask, 0);
      end
    end
    if (active_changes != 0) fail("shadow writes reached the active set without an apply");
    expect_write(AddrIntEnable, 0, 0);
    expect_write(AddrStatSelect, 0, 0);

    // apply, with alpha, headroom and hysteresis beside the older fields
    begin
      longint done_cycle;
      values.out_enable = $urandom & PortMask;
      values.tiers = $urandom & 32'h00FF_FFFF;
      values.lossless = $urandom & 32'hFF;
      values.rate = $urandom & 32'hFFFF_01FF;
      values.age = $urandom & 32'hFFFF;
      values.xon = $urandom & 32'hFFF;
      values.alpha = $urandom;
      for (int c = 0; c < 8; c++) begin
        values.reserved[c] = (c == 0) ? 32'hFFF : $urandom_range(1, 32'hFFF);
        values.quantum[c]  = $urandom_range(1, 32'hFFF);
        values.headroom[c] = (c == 1) ? 32'hFFF : $urandom & 32'hFFF;
        values.mark_cfg[c] = $urandom & MarkCfgMask;
      end
      // one class with both mark fields above their limits, one just inside
      values.mark_cfg[2] = 32'h0F0F_0FFF;
      values.mark_cfg[3] = (32'(MarkSpanLimit) << 16) | (2 * BuildC - 1);
      values.mark_enable = $urandom & 32'hFF;
      values.egress_mark = $urandom & 32'h7F;
      write_values(values);
      expect_write(AddrCtrl, 1, 0);
      done_cycle = cycle;
      for (int n = 0; n < 3; n++) expect_write(AddrCtrl, 1, 0);
      // four accesses of two cycles each can finish inside one slot only when S is 8 or more
      if (active_changes == 0) begin
        expect_read(AddrCtrl, 1, 0);
        expect_read(AddrStatus, 32'h3, 0);
      end
      repeat (2 * BuildS) @(negedge clk);
      if (active_changes != 1)
        fail($sformatf("%0d active set changes after one apply", active_changes));
      if (active_change_cycle > done_cycle + BuildS + 1)
        fail("apply landed after the first slot start");
      if (cfg.active !== expected_cfg(values)) fail("active set differs from the shadow registers");
      expect_read(AddrCtrl, 0, 0);
      expect_read(AddrStatus, 32'h1 & 32'(group_cfg.sweep_done), 0);
      expect_read(AddrOutActive, values.out_enable, 0);
    end

    // refused apply: a lossless class without a reserved minimum
    begin
      int changes_before;
      int unreserved;
      reg_values_t bad;
      bad = values;
      unreserved = $urandom_range(0, 7);
      bad.lossless = values.lossless | (32'h1 << unreserved);
      bad.reserved[unreserved] = 0;
      bad.out_enable = ~values.out_enable & PortMask;
      expect_write(AddrLossless, bad.lossless, 0);
      expect_write(AddrReservedMin + 12'(4 * unreserved), 0, 0);
      expect_write(12'h020, bad.out_enable, 0);
      changes_before = active_changes;
      expect_write(AddrCtrl, 32'h1, 1);
      expect_read(AddrCtrl, 0, 0);
      expect_write(AddrCtrl, 32'h3, 1);
      expect_read(AddrCtrl, 0, 0);
      expect_read(AddrStatus, 32'h1 & 32'(group_cfg.sweep_done), 0);
      repeat (3 * BuildS) @(negedge clk);
      if (active_changes != changes_before || cfg.active !== expected_cfg(values))
        fail("refused apply changed the active set");

      // a lossy class may have no reserved minimum
      expect_write(AddrLossless, bad.lossless & ~(32'h1 << unreserved), 0);
      bad.lossless = bad.lossless & ~(32'h1 << unreserved);
      expect_write(AddrCtrl, 32'h1, 0);
      repeat (2 * BuildS) @(negedge clk);
      if (active_changes != changes_before + 1 || cfg.active !== expected_cfg(bad))
        fail("apply of a lossy class without a reserved minimum");
      values = bad;
      values.reserved[unreserved] = 1;
      expect_write(AddrReservedMin + 12'(4 * unreserved), 1, 0);
      expect_write(12'h020, PortMask, 0);
      values.out_enable = PortMask;
      expect_write(AddrCtrl, 32'h1, 0);
      repeat (2 * BuildS) @(negedge clk);
      if (cfg.active !== expected_cfg(values)) fail("apply after the refusal");
    end

    // LOSSLESS and RESERVED_MIN writes at every offset from an accepted apply
    // to its slot start and past it, against the reserve rule model
    begin
      int u;
      int v;
      int w;
      int refused_count;
      int accepted_count;
      bit covered[6][int];
      u = $urandom_range(0, 7);
      v = (u + 1 + $urandom_range(0, 6)) % 8;
      do w = $urandom_range(0, 7); while (w == u || w == v);
      model_lossless = values.lossless[7:0];
      model_active_lossless = values.lossless[7:0];
      for (int c = 0; c < 8; c++) begin
        model_reserved[c] = values.reserved[c][11:0];
        model_active_reserved[c] = values.reserved[c][11:0];
      end
      model_pending  = 1'b0;
      rule_model_on  = 1'b1;
      refused_count  = 0;
      accepted_count = 0;
      for (int kind = 0; kind < 6; kind++) begin
        for (int start = 0; start < BuildS; start++) begin
          for (int gap = 0; gap < BuildS + 2; gap++) begin
            logic [31:0] base;
            logic [11:0] addr;
            logic [31:0] value;
            bit breaks;
            bit written;
            longint write_cycle;
            longint offset;

            // u lossy without a reserve, v lossless and w lossy with one
            base = (values.lossless & 32'hFF & ~(32'h1 << u) & ~(32'h1 << w)) | (32'h1 << v);
            expect_write(AddrLossless, base, 0);
            expect_write(AddrReservedMin + 12'(4 * v), $urandom_range(1, 32'hFFF), 0);
            expect_write(AddrReservedMin + 12'(4 * w), $urandom_range(1, 32'hFFF), 0);
            expect_write(AddrReservedMin + 12'(4 * u), 0, 0);

            unique case (kind)
              0: begin
                addr  = AddrLossless;
                value = base | (32'h1 << u);
              end
              1: begin
                addr  = AddrReservedMin + 12'(4 * v);
                value = 0;
              end
              2: begin
                addr  = AddrReservedMin + 12'(4 * v);
                value = 32'hFFFF_F000;
              end
              3: begin
                addr  = AddrLossless;
                value = (base & ~(32'h1 << v)) | (32'h1 << w);
              end
              4: begin
                addr  = AddrReservedMin + 12'(4 * w);
                value = 0;
              end
              default: begin
                addr  = AddrReservedMin + 12'(4 * v);
                value = $urandom_range(1, 32'hFFF);
              end
            endcase
            breaks = kind < 3;

            while (slot.phase != phase_t'(start)) @(negedge clk);
            reg_write(AddrCtrl, 1, error);
            if (error !== model_refused || error) fail("apply refused with every class reserved");
            repeat (gap) @(negedge clk);
            reg_write(addr, value, error);
            if (error !== model_refused)
              fail($sformatf(
                   "write %03h %08h: err %0d, model %0d", addr, value, error, model_refused));
            written = !error;
            write_cycle = model_access_cycle;
            reg_read(AddrStatus, data, error);
            if (data[1] !== model_read_pending) fail("STATUS[1] differs from the model");
            repeat (2 * BuildS) @(negedge clk);
            if (model_pending) fail("model apply still pending after two slots");

            // a write in the copy cycle is refused too, and one after it is accepted
            offset = model_copy_cycle - write_cycle;
            if (written == (breaks && offset >= 0))
              fail($sformatf(
                   "write %03h %08h at offset %0d: written %0d", addr, value, offset, written));
            covered[kind][int'(offset)] = 1'b1;
            if (written) accepted_count++;
            else refused_count++;
            if (addr == AddrLossless) expect_read(addr, 32'(model_lossless), 0);
            else expect_read(addr, 32'(model_reserved[(addr-AddrReservedMin)>>2]), 0);

            // an apply now copies the shadows, or is refused when the write broke the rule
            reg_write(AddrCtrl, 1, error);
            if (error !== model_refused) fail("second apply differs from the reserve rule model");
            repeat (2 * BuildS) @(negedge clk);
          end
        end
        for (int offset = -1; offset <= BuildS - 3; offset++) begin
          if (!covered[kind].exists(offset))
            fail($sformatf("write kind %0d never met offset %0d", kind, offset));
        end
      end
      rule_model_on = 1'b0;
      $display("[tb_csr] reserve rule: %0d writes refused, %0d accepted", refused_count,
               accepted_count);

      // leave the shadows and the active set as the apply test left them
      expect_write(AddrLossless, values.lossless, 0);
      for (int c = 0; c < 8; c++) expect_write(AddrReservedMin + 12'(4 * c), values.reserved[c], 0);
      expect_write(AddrCtrl, 32'h1, 0);
      repeat (2 * BuildS) @(negedge clk);
      if (cfg.active !== expected_cfg(values)) fail("active set after the reserve rule test");
    end

    // mark registers written at every offset from an accepted apply, copied by
    // it only when the write's pready comes before the slot start of the copy
    begin
      bit covered[3][int];
      int copied_count;
      int left_count;
      copied_count = 0;
      left_count   = 0;
      for (int kind = 0; kind < 3; kind++) begin
        for (int start = 0; start < BuildS; start++) begin
          for (int gap = 0; gap < BuildS + 2; gap++) begin
            reg_values_t next;
            logic [11:0] addr;
            logic [31:0] value;
            int c;
            longint copy_fall;
            longint offset;
            bit copied;

            next = values;
            c = $urandom_range(0, 7);
            do begin
              unique case (kind)
                0: next.mark_enable = $urandom & 32'hFF;
                1: next.egress_mark = $urandom & 32'h7F;
                default: next.mark_cfg[c] = $urandom & MarkCfgMask;
              endcase
            end while (expected_cfg(
                next
            ) === expected_cfg(
                values
            ));
            unique case (kind)
              0: begin
                addr  = AddrMarkEnable;
                value = next.mark_enable;
              end
              1: begin
                addr  = AddrEgressMark;
                value = next.egress_mark;
              end
              default: begin
                addr  = AddrMarkCfg + 12'(4 * c);
                value = next.mark_cfg[c];
              end
            endcase

            @(negedge clk);
            ready_falls.delete();
            ready_phases.delete();
            while (slot.phase != phase_t'(start)) @(negedge clk);
            expect_write(AddrCtrl, 1, 0);
            repeat (gap) @(negedge clk);
            expect_write(addr, value | ~MarkCfgMask, 0);
            repeat (2 * BuildS + 2) @(negedge clk);
            if (ready_falls.size() != 2) begin
              fail($sformatf("%0d accesses seen for an apply and a write", ready_falls.size()));
              continue;
            end

            copy_fall = ready_falls[0] + BuildS - ready_phases[0];
            offset = ready_falls[1] - copy_fall;
            copied = offset < 0;
            covered[kind][int'(offset)] = 1'b1;
            if (copied) copied_count++;
            else left_count++;
            if (cfg.active !== expected_cfg(copied ? next : values))
              fail($sformatf(
                   "write %03h %08h at offset %0d from the copy: active set %s the write",
                   addr,
                   value,
                   offset,
                   copied ? "without" : "with"
                   ));
            expect_read(addr, value, 0);

            expect_write(AddrCtrl, 1, 0);
            repeat (2 * BuildS) @(negedge clk);
            if (cfg.active !== expected_cfg(next))
              fail("mark registers not copied by the next apply");
            values = next;
          end
        end
        for (int offset = -1; offset <= 1; offset++) begin
          if (!covered[kind].exists(offset))
            fail($sformatf("mark write kind %0d never met offset %0d", kind, offset));
        end
      end
      $display("[tb_csr] mark apply timing: %0d writes copied, %0d left for the next apply",
               copied_count, left_count);
    end

    // group table waits for the sweep, then writes and reads
    begin
      int waits;
      logic [31:0] bitmaps[int];
      if (group_cfg.sweep_done) fail("sweep ended before the group test");
      expect_write(12'h080, BuildG + 3, 0);
      sweep_release = 1;
      apb(1, 12'h084, 32'hFFFF_FFFF, data, error, waits);
      if (!group_cfg.sweep_done || error || waits < SweepCycles)
        fail("group write completed before the sweep ended");
      if (!group_table.exists(3) || group_table[3] != PortMask) fail("group write index or bitmap");
      bitmaps[3] = PortMask;
      for (int n = 0; n < 20; n++) begin
        int index;
        logic [31:0] value;
        index = $urandom_range(0, BuildG - 1);
        value = $urandom;
        expect_write(12'h080, index, 0);
        apb(1, 12'h084, value, data, error, waits);
        if (error || waits != 1) fail($sformatf("group write took %0d wait cycles", waits));
        bitmaps[index] = value & PortMask;
      end
      foreach (bitmaps[index]) begin
        expect_write(12'h080, index, 0);
        apb(0, 12'h084, 0, data, error, waits);
        if (error || waits > 9) fail($sformatf("group read took %0d wait cycles", waits));
        if (data !== bitmaps[index])
          fail($sformatf("group %0d read %08h, wrote %08h", index, data, bitmaps[index]));
      end
      if (group_writes != 21)
        fail($sformatf("%0d group writes for 21 register writes", group_writes));
      expect_read(AddrStatus, 32'h1, 0);
    end

    // buffer occupancy and flush state
    begin
      logic [31:0] used[NumPorts];
      port_mask_t flushing;
      for (int i = 0; i < NumPorts; i++) begin
        used[i] = $urandom_range(0, BuildC);
        stats.buf_used[i] = len_t'(used[i]);
      end
      for (int i = 0; i < NumPorts; i++) expect_read(AddrBufUsed + 12'(4 * i), used[i], 0);
      flushing = port_mask_t'({$urandom, $urandom}) | port_mask_t'(1);
      flush.flushing = flushing;
      expect_read(AddrFlushBusy, 32'(flushing), 0);
      expect_read(AddrStatus, 32'h5, 0);
      flush.flushing = '0;
      expect_read(AddrFlushBusy, 0, 0);
      expect_read(AddrStatus, 32'h1, 0);
    end

    // error injection, one pulse per write
    for (int n = 0; n < 12; n++) begin
      logic [31:0] value;
      int pulses_before;
      value = $urandom & 32'h001F_0301;
      pulses_before = inject_pulses;
      expect_write(12'h09C, value, 0);
      repeat (3) @(negedge clk);
      if (value[20:16] < BuildN) begin
        if (inject_pulses != pulses_before + 1 || inject_seen != value)
          fail($sformatf(
               "injection %08h: %0d pulses, fields %08h",
               value,
               inject_pulses - pulses_before,
               inject_seen
               ));
      end else if (inject_pulses != pulses_before) begin
        fail("injection for a missing input");
      end
    end

    // corrected errors are counted per word, uncorrectable ones fence and record
    begin
      int first_input;
      longint unsigned count_before[NumMems];
      longint unsigned count_after;
      expect_write(AddrIntEnable, 32'h3, 0);
      for (int n = 0; n < 10; n++) begin
        @(negedge clk);
        for (int i = 0; i < NumPorts; i++)
        for (int m = 0; m < NumMems; m++) err.sbe_count[i][m] = sbe_count_t'($urandom);
        @(negedge clk);
        set_sbe('0);
      end
      repeat (4) @(negedge clk);
      expect_read(AddrEccCorrected, 32'(corrected_tally), 0);
      expect_read(AddrIntStatus, (corrected_tally != 0) ? 32'h2 : 32'h0, 0);
      if (irq !== (corrected_tally != 0)) fail("irq does not follow a corrected error");
      expect_write(AddrIntStatus, 32'h2, 0);
      expect_read(AddrIntStatus, 0, 0);
      if (irq !== 1'b0) fail("irq after clear");

      // two inputs fail in one cycle with a corrected error beside them, and
      // input 0 finds the error in its reference counts and next pointers
      for (int m = 0; m < NumMems; m++) read_counter(7, 0, m, count_before[m]);
      @(negedge clk);
      first_input = (BuildN > 2) ? 2 : 1;
      err.dbe = '0;
      err.dbe[first_input] = 1'b1;
      err.dbe[0] = 1'b1;
      set_sbe(port_mask_t'(1));
      err.dbe_mem[first_input] = 2'd2;
      err.dbe_mask[first_input] = 3'b100;
      err.dbe_addr[first_input] = ptr_t'(5);
      err.dbe_mem[0] = 2'd1;
      err.dbe_mask[0] = 3'b110;
      err.dbe_addr[0] = ptr_t'(9);
      @(negedge clk);
      clear_events();
      repeat (4) @(negedge clk);
      quiet_slots(StatAgeSlots);
      for (int m = 0; m < NumMems; m++) begin
        read_counter(7, 0, m, count_after);
        if (count_after != count_before[m] + ((m == 0) ? 0 : 1))
          fail($sformatf(
               "uncorrectable count of input 0 memory %0d went from %0d to %0d",
               m,
               count_before[m],
               count_after
               ));
      end
      repeat (4) @(negedge clk);
      expect_read(12'h090, 32'(1 << first_input) | 32'h1, 0);
      reg_read(12'h094, data, error);
      if (data != (32'h8000_0000 | (2 << 28) | (first_input << 20) | 5) && data != (32'h8000_0000 | (1 << 28) | 9))
        fail($sformatf("ECC_FIRST %08h", data));
      expect_read(AddrEccCorrected, 32'(corrected_tally), 0);
      expect_read(AddrIntStatus, 32'h3, 0);

      // a later error keeps the first record
      @(negedge clk);
      err.dbe[BuildN-1] = 1'b1;
      err.dbe_mem[BuildN-1] = 2'd0;
      err.dbe_mask[BuildN-1] = 3'b001;
      err.dbe_addr[BuildN-1] = ptr_t'(1);
      @(negedge clk);
      clear_events();
      begin
        logic [31:0] again;
        reg_read(12'h094, again, error);
        if (again != data) fail("ECC_FIRST overwritten");
      end
      expect_read(12'h090, 32'(1 << first_input) | 32'h1 | (32'h1 << (BuildN - 1)), 0);
      expect_write(AddrIntStatus, 32'h3, 0);
      expect_write(AddrIntEnable, 32'h0, 0);
    end

    // every interrupt source alone, then beside a clear in either access cycle
    for (int bit_index = 0; bit_index < IntBits; bit_index++) begin
      expect_read(AddrIntStatus, 0, 0);
      pulse_source(bit_index);
      repeat (2) @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq from disabled source %0d", bit_index));
      expect_read(AddrIntStatus, 32'h1 << bit_index, 0);
      expect_write(AddrIntEnable, 32'h1F & ~(32'h1 << bit_index), 0);
      @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq with source %0d masked", bit_index));
      expect_write(AddrIntEnable, 32'h1 << bit_index, 0);
      @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("no irq from source %0d", bit_index));
      expect_write(AddrIntStatus, 32'h1F & ~(32'h1 << bit_index), 0);
      expect_read(AddrIntStatus, 32'h1 << bit_index, 0);
      expect_write(AddrIntStatus, 32'h1 << bit_index, 0);
      @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq after clearing source %0d", bit_index));
      expect_read(AddrIntStatus, 0, 0);
      for (int late = 0; late < 2; late++) begin
        psel   = 1'b1;
        pwrite = 1'b1;
        paddr  = AddrIntStatus;
        pwdata = 32'h1F;
        @(negedge clk);
        penable = 1'b1;
        if (late == 0) set_source(bit_index, 1'b1);
        @(negedge clk);
        set_source(bit_index, 1'b0);
        if (late == 1) set_source(bit_index, 1'b1);
        @(negedge clk);
        set_source(bit_index, 1'b0);
        psel = 1'b0;
        penable = 1'b0;
        @(negedge clk);
        if (irq !== 1'b1) fail($sformatf("irq lost, source %0d beside a clear", bit_index));
        expect_read(AddrIntStatus, 32'h1 << bit_index, 0);
        expect_write(AddrIntStatus, 32'h1 << bit_index, 0);
      end
      expect_write(AddrIntEnable, 0, 0);
    end

    // every counter set under random traffic
    quiet_slots(StatAgeSlots);
    check_counters("after directed events");
    traffic = TrafficRandom;
    repeat (300 * BuildS) @(negedge clk);
    quiet_slots(StatAgeSlots);
    check_counters("random traffic");

    // every source in every cycle
    traffic = TrafficFull;
    repeat (200 * BuildS) @(negedge clk);
    quiet_slots(StatAgeSlots);
    check_counters("full load");
    if (corrected_tally < 64'hFFFF_FFFF) expect_read(AddrEccCorrected, 32'(corrected_tally), 0);

    // reads under full load return every event at least 16 slots old
    traffic = TrafficFull;
    for (int n = 0; n < 24; n++) begin
      int set;
      int port;
      int sub;
      longint unsigned floor;
      longint unsigned got;
      set   = $urandom_range(0, NumSets - 1);
      port  = $urandom_range(0, NumPorts - 1);
      sub   = $urandom_range(0, subs_of(set) - 1);
      floor = tally[set][port][sub];
      repeat (StatAgeSlots * BuildS) @(negedge clk);
      read_counter(set, port, sub, got);
      if (got < (floor & CounterMask) || got > (tally[set][port][sub] & CounterMask))
        fail($sformatf(
             "set %0d port %0d sub %0d read %0d under load, floor %0d, tally %0d",
             set,
             port,
             sub,
             got,
             floor,
             tally[set][port][sub]
             ));
    end
    quiet_slots(StatAgeSlots);

    // selections without a counter read as zero
    begin
      int bad_selects[$];
      bad_selects = '{
          select_value(9, 0, 0),
          select_value(15, 1, 1),
          select_value(6, 0, 3),
          select_value(7, 1, 7)
      };
      if (BuildN < 32) begin
        bad_selects.push_back(select_value(0, BuildN, 0));
        bad_selects.push_back(select_value(3, 31, 0));
        bad_selects.push_back(select_value(8, BuildN, 2));
      end
      foreach (bad_selects[k]) begin
        expect_write(AddrStatSelect, bad_selects[k], 0);
        expect_read(AddrStatLow, 0, 0);
        expect_read(AddrStatHigh, 0, 0);
      end
    end

    // a read across a carry of the low word is one value
    begin
      int carried;
      carried = 0;
      preload_one(64'h0000_0000_FFFF_FDA8);
      traffic = TrafficOneFlush;
      for (int n = 0; n < 40; n++) begin
        longint unsigned floor;
        longint unsigned got;
        floor = tally[2][OnePort][OneClass];
        read_counter(2, OnePort, OneClass, got);
        if (got < floor || got > tally[2][OnePort][OneClass])
          fail($sformatf(
               "read %012h across the carry, floor %012h, tally %012h",
               got,
               floor,
               tally[2][OnePort][OneClass]
               ));
        if (got[32]) carried++;
      end
      if (carried == 0 || carried == 40)
        fail($sformatf("carry not straddled, %0d of 40 reads above it", carried));
      quiet_slots(StatAgeSlots);
      check_counters("after the carry");
    end

    // the high word is latched by STAT_LOW, and a counter wraps at 2^48
    begin
      longint unsigned got;
      logic [31:0] low;
      preload_one(CounterMask - 64'd1000);
      quiet_slots(2);
      expect_write(AddrStatSelect, select_value(2, OnePort, OneClass), 0);
      reg_read(AddrStatLow, low, error);
      expect_write(AddrStatSelect, select_value(0, 0, 0), 0);
      expect_read(AddrStatHigh, 32'hFFFF, 0);
      traffic = TrafficOneFlush;
      repeat (600) @(negedge clk);
      quiet_slots(StatAgeSlots);
      expect_read(AddrStatHigh, 32'hFFFF, 0);
      read_counter(2, OnePort, OneClass, got);
      if (got != (tally[2][OnePort][OneClass] & CounterMask) || got > 64'd2000)
        fail($sformatf("counter after the wrap %0d, tally %0d", got, tally[2][OnePort][OneClass]));
      tally[2][OnePort][OneClass] &= CounterMask;
      check_counters("after the wrap");
    end

    // clear sweep with traffic stopped, then with traffic running
    begin
      int polls;
      expect_write(AddrCtrl, 32'h2, 0);
      reg_read(AddrCtrl, data, error);
      if (data !== 32'h2) fail($sformatf("CTRL %08h right after STAT_CLEAR", data));
      reg_read(AddrStatus, data, error);
      if (data[3] !== 1'b1) fail("STATUS[3] low right after STAT_CLEAR");
      polls = 0;
      do begin
        reg_read(AddrStatus, data, error);
        polls++;
      end while (data[3] && polls < 100);
      if (data[3]) fail("clear still running after 100 polls");
      expect_read(AddrCtrl, 0, 0);
      zero_tally();
      check_counters("after a clear");

      // events of the clear itself may or may not be counted
      traffic = TrafficRandom;
      repeat (20 * BuildS) @(negedge clk);
      begin
        longint unsigned at_write[NumSets][NumPorts][NumClasses];
        longint unsigned at_done [NumSets][NumPorts][NumClasses];
        at_write = tally;
        expect_write(AddrCtrl, 32'h2, 0);
        polls = 0;
        do begin
          reg_read(AddrStatus, data, error);
          polls++;
        end while (data[3] && polls < 100);
        if (data[3]) fail("clear under traffic still running after 100 polls");
        at_done = tally;
        repeat (10 * BuildS) @(negedge clk);
        quiet_slots(StatAgeSlots);
        for (int set = 0; set < NumSets; set++) begin
          for (int n = 0; n < 4; n++) begin
            int p;
            int sub;
            longint unsigned got;
            longint unsigned least;
            longint unsigned most;
            p = $urandom_range(0, NumPorts - 1);
            sub = $urandom_range(0, subs_of(set) - 1);
            least = tally[set][p][sub] - at_done[set][p][sub];
            most = tally[set][p][sub] - at_write[set][p][sub];
            read_counter(set, p, sub, got);
            if (got < least || got > most)
              fail($sformatf(
                   "set %0d port %0d sub %0d after a clear under traffic: %0d, not in %0d to %0d",
                   set,
                   p,
                   sub,
                   got,
                   least,
                   most
                   ));
          end
        end
      end
    end

    // ECC_CORRECTED saturates, from a count written behind the register
    quiet_slots(1);
    dut.ecc_corrected_q = 32'hFFFF_FF00;
    corrected_tally = 64'hFFFF_FF00;
    traffic = TrafficRandom;
    repeat (20 * BuildS) @(negedge clk);
    quiet_slots(1);
    if (corrected_tally != 64'hFFFF_FFFF) fail("corrected-word traffic too light to saturate");
    expect_read(AddrEccCorrected, 32'hFFFF_FFFF, 0);

    // back-to-back accesses, each read sees the write before it
    for (int n = 0; n < 16; n++) begin
      logic [31:0] value;
      value = $urandom & 32'h0007_1F0F;
      expect_write(AddrStatSelect, value, 0);
      expect_read(AddrStatSelect, value, 0);
      expect_write(AddrIntEnable, value & 32'h1F, 0);
      expect_read(AddrIntEnable, value & 32'h1F, 0);
    end
    expect_write(AddrIntEnable, 0, 0);

    // reset in mid-traffic with irq high, then an access in the first cycle after it
    begin
      logic [31:0] got;
      int waits;
      expect_write(AddrIntEnable, 32'h1F, 0);
      traffic = TrafficRandom;
      repeat (10 * BuildS) @(negedge clk);
      if (irq !== 1'b1) fail("irq low before the reset test");
      rst_n = 1'b0;
      @(negedge clk);
      for (int n = 0; n < 6; n++) begin
        if (irq !== 1'b0 || pready !== 1'b0) fail("irq or pready high in reset");
        @(negedge clk);
      end
      traffic = TrafficOff;
      @(negedge clk);
      rst_n = 1'b1;
      apb(0, 12'h000, 0, got, error, waits);
      if (got !== 32'h4D56_5130 || error || waits != 1)
        fail("ID read in the first cycle after reset");
      // the group-table stand-in sweeps again, and BUF_USED follows the testbench's inputs
      foreach (regs[k]) begin
        if (regs[k].addr != AddrStatus &&
            !(regs[k].addr >= AddrBufUsed && regs[k].addr < AddrBufUsed + 12'(4 * BuildN)))
          expect_read(regs[k].addr, regs[k].reset, 0);
      end
      check_counters("after a reset");
      traffic = TrafficRandom;
      repeat (50 * BuildS) @(negedge clk);
      quiet_slots(StatAgeSlots);
      check_counters("traffic after a reset");
    end

    repeat (5) @(negedge clk);
    $display("[tb_csr] longest STAT_LOW read: %0d wait cycles", stat_waits_max);
    if (errors == 0) $display("PASS: tb_csr");
    else $display("FAIL: tb_csr, %0d errors", errors);
    done = 1'b1;
  end

  // interrupt sources by INT_STATUS bit
  task automatic set_source(int bit_index, bit value);
    unique case (bit_index)
      IntUncorrectable: begin
        err.dbe[0] = value;
        err.dbe_mask[0] = value ? 3'b001 : '0;
      end
      IntCorrected: err.sbe_count[0][NumMems-1] = sbe_count_t'(value);
      IntMalformed: stats.malformed[NumPorts-1] = value;
      IntLosslessDrop: stats.lossless_drop[0] = value;
      IntFlushDone: flush.done[NumPorts-1] = value;
      default: ;
    endcase
  endtask

  task automatic pulse_source(int bit_index);
    @(negedge clk);
    set_source(bit_index, 1'b1);
    @(negedge clk);
    set_source(bit_index, 1'b0);
  endtask

  initial begin
    #20000000;
    $display("FAIL: tb_csr timed out");
    $finish;
  end

endmodule
