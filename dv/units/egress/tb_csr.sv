module tb_csr;
  import mv_pkg::*;

  localparam int Seed = 11;
  localparam int SweepCycles = 40;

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

  // no flush runs in this testbench
  assign cfg.out_active = cfg.active.out_enable;
  assign flush.flushing = '0;
  assign flush.done = '0;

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

  // error and occupancy inputs
  task automatic set_sbe(input port_mask_t bits);
    for (int i = 0; i < NumPorts; i++) begin
      for (int m = 0; m < NumMems; m++) err.sbe_count[i][m] = '0;
      err.sbe_count[i][0] = sbe_count_t'(bits[i]);
    end
  endtask

  initial begin
    set_sbe('0);
    err.dbe = '0;
    for (int i = 0; i < NumPorts; i++) begin
      err.dbe_mem[i] = '0;
      err.dbe_addr[i] = '0;
      stats.buf_used[i] = '0;
      stats.in_class[i] = '0;
      stats.out_class[i] = '0;
    end
    stats.malformed = '0;
    stats.accepted = '0;
    stats.dropped = '0;
    stats.served = '0;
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

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, output bit error);
    int waits;
    apb(0, addr, 0, data, error, waits);
    if (addr != 12'h084 && waits != 1)
      fail($sformatf("read of %03h took %0d wait cycles", addr, waits));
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
    add(12'h010, Rw, 0, '0);
    add(12'h014, Ro, 0, '0);
    add(12'h018, W1c, 0, '0);
    add(12'h01C, Rw, 0, 32'h3);
    add(12'h020, Shadow, PortMask, PortMask);
    add(12'h024, Shadow, 32'h00FA_C688, 32'h00FF_FFFF);
    add(12'h028, Shadow, 0, 32'hFF);
    add(12'h02C, Shadow, 32'h0040_0004, 32'hFFFF_000F);
    add(12'h030, Shadow, 512, 32'hFFFF);
    for (int c = 0; c < 8; c++) add(12'h040 + 12'(4 * c), Shadow, BuildC / 64, 32'hFFF);
    for (int c = 0; c < 8; c++) add(12'h060 + 12'(4 * c), Shadow, 256, 32'hFFF);
    add(12'h080, Rw, 0, 32'hFFF);
    add(12'h090, Ro, 0, '0);
    add(12'h094, Ro, 0, '0);
    add(12'h098, Ro, 0, '0);
    add(12'h09C, Wo, 0, '0);
    for (int i = 0; i < BuildN; i++) add(12'h100 + 12'(4 * i), Ro, 0, '0);
  endfunction

  // expected active set from register values
  function automatic cfg_t expected_cfg(logic [31:0] out_enable, logic [31:0] tiers,
                                        logic [31:0] lossless, logic [31:0] rate, logic [31:0] age,
                                        logic [31:0] reserved[8], logic [31:0] quantum[8]);
    cfg_t want;
    want.out_enable = port_mask_t'(out_enable);
    for (int c = 0; c < 8; c++) begin
      int limit;
      want.class_tier[c] = tiers[3*c+:3];
      want.drr_quantum[c] = QuantumWidth'(quantum[c]);
      limit = (1 << LenWidth) - 1;
      want.reserved_min[c] = (reserved[c] > limit) ? len_t'(limit) : len_t'(reserved[c]);
    end
    want.lossless   = lossless[7:0];
    want.rate_shift = rate[3:0];
    want.rate_floor = rate[31:16];
    want.age_limit  = age[15:0];
    return want;
  endfunction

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

  logic [31:0] data;
  bit error;
  logic [31:0] reserved[8];
  logic [31:0] quantum[8];
  logic [31:0] reset_reserved[8];
  logic [31:0] reset_quantum[8];

  initial begin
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
    for (int c = 0; c < 8; c++) begin
      reset_reserved[c] = BuildC / 64;
      reset_quantum[c]  = 256;
    end
    if (cfg.active !== expected_cfg(
            PortMask, 32'h00FA_C688, 0, 32'h0040_0004, 512, reset_reserved, reset_quantum
        ))
      fail("active set after reset");
    foreach (regs[k]) expect_read(regs[k].addr, regs[k].reset, 0);

    // unmapped addresses
    begin
      logic [11:0] holes[$];
      holes = '{
          12'h00C,
          12'h034,
          12'h038,
          12'h03C,
          12'h088,
          12'h08C,
          12'h0A0,
          12'h0FC,
          12'hFFC,
          12'h001,
          12'h022
      };
      if (BuildN < 32) holes.push_back(12'h100 + 12'(4 * BuildN));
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

    // read-write and shadow fields
    foreach (regs[k]) begin
      if (regs[k].access == Rw || regs[k].access == Shadow) begin
        logic [31:0] pattern;
        if (regs[k].addr == 12'h010) continue;
        pattern = $urandom;
        expect_write(regs[k].addr, 32'hFFFF_FFFF, 0);
        expect_read(regs[k].addr, regs[k].mask, 0);
        expect_write(regs[k].addr, 0, 0);
        expect_read(regs[k].addr, 0, 0);
        expect_write(regs[k].addr, pattern, 0);
        expect_read(regs[k].addr, pattern & regs[k].mask, 0);
      end
    end
    if (active_changes != 0) fail("shadow writes reached the active set without an apply");
    expect_write(12'h01C, 0, 0);

    // apply
    begin
      logic [31:0] out_enable, tiers, lossless, rate, age;
      longint done_cycle;
      out_enable = $urandom & PortMask;
      tiers = $urandom & 32'h00FF_FFFF;
      lossless = $urandom & 32'hFF;
      rate = $urandom & 32'hFFFF_000F;
      age = $urandom & 32'hFFFF;
      expect_write(12'h020, out_enable, 0);
      expect_write(12'h024, tiers, 0);
      expect_write(12'h028, lossless, 0);
      expect_write(12'h02C, rate, 0);
      expect_write(12'h030, age, 0);
      for (int c = 0; c < 8; c++) begin
        reserved[c] = (c == 0) ? 32'hFFF : $urandom & 32'hFFF;
        quantum[c]  = $urandom & 32'hFFF;
        expect_write(12'h040 + 12'(4 * c), reserved[c], 0);
        expect_write(12'h060 + 12'(4 * c), quantum[c], 0);
      end
      expect_write(12'h010, 1, 0);
      done_cycle = cycle;
      for (int n = 0; n < 3; n++) expect_write(12'h010, 1, 0);
      // four accesses of two cycles each can finish inside one slot only when S is 8 or more
      if (active_changes == 0) begin
        expect_read(12'h010, 1, 0);
        expect_read(12'h014, 32'h3, 0);
      end
      repeat (2 * BuildS) @(negedge clk);
      if (active_changes != 1)
        fail($sformatf("%0d active set changes after one apply", active_changes));
      if (active_change_cycle > done_cycle + BuildS + 1)
        fail("apply landed after the first slot start");
      if (cfg.active !== expected_cfg(out_enable, tiers, lossless, rate, age, reserved, quantum))
        fail("active set differs from the shadow registers");
      expect_read(12'h010, 0, 0);
      expect_read(12'h014, 32'h1 & 32'(group_cfg.sweep_done), 0);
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
      expect_read(12'h014, 32'h1, 0);
    end

    // buffer occupancy
    begin
      logic [31:0] used[NumPorts];
      for (int i = 0; i < NumPorts; i++) begin
        used[i] = $urandom_range(0, BuildC);
        stats.buf_used[i] = len_t'(used[i]);
      end
      for (int i = 0; i < NumPorts; i++) expect_read(12'h100 + 12'(4 * i), used[i], 0);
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

    // corrected errors are counted per input, uncorrectable ones fence and record
    begin
      int corrected;
      int first_input;
      corrected = 0;
      expect_write(12'h01C, 32'h3, 0);
      for (int n = 0; n < 10; n++) begin
        port_mask_t bits;
        bits = port_mask_t'({$urandom, $urandom});
        @(negedge clk);
        set_sbe(bits);
        @(negedge clk);
        set_sbe('0);
        corrected += $countones(bits);
      end
      expect_read(12'h098, corrected, 0);
      expect_read(12'h018, (corrected != 0) ? 32'h2 : 32'h0, 0);
      if (irq !== (corrected != 0)) fail("irq does not follow a corrected error");
      expect_write(12'h018, 32'h2, 0);
      expect_read(12'h018, 0, 0);
      if (irq !== 1'b0) fail("irq after clear");

      // two inputs fail in one cycle with a corrected error beside them
      @(negedge clk);
      first_input = (BuildN > 2) ? 2 : 1;
      err.dbe = '0;
      err.dbe[first_input] = 1'b1;
      err.dbe[0] = 1'b1;
      set_sbe(port_mask_t'(1));
      err.dbe_mem[first_input] = 2'd2;
      err.dbe_addr[first_input] = ptr_t'(5);
      err.dbe_mem[0] = 2'd1;
      err.dbe_addr[0] = ptr_t'(9);
      @(negedge clk);
      err.dbe = '0;
      set_sbe('0);
      expect_read(12'h090, 32'(1 << first_input) | 32'h1, 0);
      reg_read(12'h094, data, error);
      if (data != (32'h8000_0000 | (2 << 28) | (first_input << 20) | 5) && data != (32'h8000_0000 | (1 << 28) | 9))
        fail($sformatf("ECC_FIRST %08h", data));
      expect_read(12'h098, corrected + 1, 0);
      expect_read(12'h018, 32'h3, 0);

      // a later error keeps the first record
      @(negedge clk);
      err.dbe[BuildN-1] = 1'b1;
      err.dbe_mem[BuildN-1] = 2'd0;
      err.dbe_addr[BuildN-1] = ptr_t'(1);
      @(negedge clk);
      err.dbe = '0;
      begin
        logic [31:0] again;
        reg_read(12'h094, again, error);
        if (again != data) fail("ECC_FIRST overwritten");
      end
      expect_read(12'h090, 32'(1 << first_input) | 32'h1 | (32'h1 << (BuildN - 1)), 0);

      // an event beside a clear keeps its bit, whichever access cycle takes the write
      expect_write(12'h018, 32'h3, 0);
      expect_read(12'h018, 0, 0);
      for (int late = 0; late < 2; late++) begin
        psel   = 1'b1;
        pwrite = 1'b1;
        paddr  = 12'h018;
        pwdata = 32'h3;
        @(negedge clk);
        penable = 1'b1;
        if (late == 0) err.dbe[1] = 1'b1;
        @(negedge clk);
        err.dbe = '0;
        if (late == 1) err.dbe[1] = 1'b1;
        @(negedge clk);
        err.dbe = '0;
        psel = 1'b0;
        penable = 1'b0;
        expect_read(12'h018, 32'h1, 0);
        if (irq !== 1'b1) fail("irq lost with a clear beside an event");
        expect_write(12'h018, 32'h1, 0);
      end
      expect_write(12'h01C, 32'h0, 0);
    end

    repeat (5) @(negedge clk);
    if (errors == 0) $display("PASS: tb_csr");
    else $display("FAIL: tb_csr, %0d errors", errors);
    done = 1'b1;
  end

  initial begin
    #2000000;
    $display("FAIL: tb_csr timed out");
    $finish;
  end

endmodule
