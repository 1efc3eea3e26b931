package mv_pkg;

  // constants are shared by every build, and not every unit uses all of them
  /* verilator lint_off UNUSEDPARAM */

  // build selection
`ifdef MV_BUILD_LARGE
  localparam int NumPorts = 32;
  localparam int DataWidth = 512;
  localparam int CellsPerInput = 2048;
  localparam int NumGroups = 4096;
  localparam int EgressCells = 64;
  localparam int GroupTableCopies = 8;
`elsif MV_BUILD_FORMAL
  localparam int NumPorts = 4;
  localparam int DataWidth = 256;
  localparam int CellsPerInput = 16;
  localparam int NumGroups = 16;
  localparam int EgressCells = 8;
  localparam int GroupTableCopies = 1;
`elsif MV_BUILD_PNR
  localparam int NumPorts = 4;
  localparam int DataWidth = 256;
  localparam int CellsPerInput = 64;
  localparam int NumGroups = 16;
  localparam int EgressCells = 8;
  localparam int GroupTableCopies = 1;
`else
  localparam int NumPorts = 8;
  localparam int DataWidth = 256;
  localparam int CellsPerInput = 1024;
  localparam int NumGroups = 1024;
  localparam int EgressCells = 64;
  localparam int GroupTableCopies = 1;
`endif

  // cell geometry
  localparam int NumClasses = 8;
  localparam int CellBytes = 256;
  localparam int HeaderBytes = 16;
  localparam int PayloadMaxBytes = CellBytes - HeaderBytes;
  localparam int BeatBytes = DataWidth / 8;
  localparam int BeatsPerCell = CellBytes / BeatBytes;
  localparam int SlotCycles = BeatsPerCell;

  // widths
  localparam int PortWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int ClassWidth = 3;
  localparam int TierWidth = 3;
  localparam int PtrWidth = $clog2(CellsPerInput);
  localparam int GroupWidth = $clog2(NumGroups);
  localparam int DestWidth = 12;
  localparam int PayloadLenWidth = 8;
  localparam int FlowHashWidth = 16;
  localparam int PhaseWidth = $clog2(SlotCycles);
  localparam int BeatWidth = $clog2(BeatsPerCell);
  localparam int SlotCountWidth = 16;
  localparam int LenWidth = PtrWidth + 1;
  localparam int RefCountWidth = 6;
  localparam int EgressCreditWidth = $clog2(EgressCells + 1);
  localparam int QuantumWidth = 12;
  localparam int RateWidth = 16;
  localparam int RateShiftWidth = 4;
  localparam int CeilingWidth = 5;
  localparam int AgeWidth = 16;
  localparam int AlphaWidth = 4;
  localparam int AlphaBias = 6;
  localparam int CounterWidth = 48;

  // congestion marking
  localparam int MarkSpanWidth = 4;
  localparam int MarkPexpWidth = 4;
  localparam int MarkSpanMax = 12;
  localparam int MarkRandWidth = 16;
  localparam int MarkLfsrDegree = 521;
  localparam int MarkLfsrTap = 32;
  localparam int EgressMarkWidth = 7;

  // weights and arbiter keys
  localparam int WeightWidth = 14;
  localparam int LogIntWidth = 5;
  localparam int LogFracWidth = 10;
  localparam int LogWidth = LogIntWidth + LogFracWidth;
  localparam int KeyWidth = 1 + TierWidth + LogWidth;
  localparam int KeyExtraWidth = KeyWidth - WeightWidth;

  // scheduler pipeline
  localparam int ArbStages = 2;
  localparam int IterationCycles = 5;
  localparam int Iterations = 3;
  localparam int EngineCycles = 1 + Iterations * IterationCycles + 1;
  localparam int CommitLatencySlots = (EngineCycles - 1) / SlotCycles + 1;
  localparam int NumEngines = CommitLatencySlots;
  localparam int EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int PendWidth = $clog2(NumEngines + 1);

  // phases within a slot
  localparam int PhSnapshot = 3;
  localparam int PhMatch = 0;
  localparam int PhBind = 1;
  localparam int PhCommit = 2;
  localparam int PhDequeue = 3;
  localparam int PhEnqueue = 1;
  localparam int PhRead = (PhDequeue + 1) % SlotCycles;

  // ingress timing
  localparam int AllocLatency = 2;
  localparam int GroupLookupMaxLatency = SlotCycles;

  // memory identifiers for error reports and injection
  localparam int MemIdWidth = 2;
  localparam logic [MemIdWidth-1:0] MemFreeList = 2'd0;
  localparam logic [MemIdWidth-1:0] MemRefCount = 2'd1;
  localparam logic [MemIdWidth-1:0] MemNextPtr = 2'd2;
  localparam int NumMems = 3;
  localparam int SbeCountWidth = $clog2(NumPorts + 2);

  // output flush, slot starts from the disable before in-flight cells have reached the egress
  localparam int FlushSettleSlots = 4;

  // interrupt sources, bit numbers of INT_STATUS
  localparam int IntBits = 5;
  localparam int IntUncorrectable = 0;
  localparam int IntCorrected = 1;
  localparam int IntMalformed = 2;
  localparam int IntLosslessDrop = 3;
  localparam int IntFlushDone = 4;

  typedef logic [PortWidth-1:0] port_t;
  typedef logic [NumPorts-1:0] port_mask_t;
  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [TierWidth-1:0] tier_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [SlotCountWidth-1:0] slot_count_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [RefCountWidth-1:0] refcount_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [BeatBytes-1:0] keep_t;
  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [PendWidth-1:0] pend_t;
  typedef logic [EgressCreditWidth-1:0] credit_t;
  typedef logic [MemIdWidth-1:0] mem_id_t;
  typedef logic [NumMems-1:0] mem_mask_t;
  typedef logic [AlphaWidth-1:0] alpha_t;
  typedef logic [SbeCountWidth-1:0] sbe_count_t;
  typedef logic [MarkRandWidth-1:0] mark_rand_t;
  typedef logic [MarkLfsrDegree-1:0] mark_state_t;

  // cell header, byte k of the first beat is tdata[8k+7:8k]
  typedef struct packed {
    logic [7:0] crc_low;        // byte 15
    logic [7:0] crc_high;       // byte 14
    logic [63:0] reserved_tail; // bytes 13..6
    logic [FlowHashWidth-1:0] flow_hash;  // bytes 5..4, byte 4 low
    logic [7:0] payload_len;    // byte 3
    logic [3:0] reserved_dest;  // byte 2 bits 7:4
    logic [3:0] dest_high;      // byte 2 bits 3:0
    logic [7:0] dest_low;       // byte 1
    logic [1:0] reserved_flags; // byte 0 bits 7:6
    logic ce;                   // byte 0 bit 5
    logic ect;                  // byte 0 bit 4
    logic multicast;            // byte 0 bit 3
    logic [2:0] cls;            // byte 0 bits 2:0
  } header_t;

  localparam int HeaderWidth = $bits(header_t);
  localparam int CrcWidth = 16;
  localparam logic [CrcWidth-1:0] CrcPoly = 16'h1021;
  localparam logic [CrcWidth-1:0] CrcInit = 16'hFFFF;
  // check change of setting byte 0 bit 5 over the fixed fourteen bytes
  localparam logic [CrcWidth-1:0] CrcCeDelta = 16'h9DCF;

  typedef enum logic {
    EnqAdmit = 1'b0,
    EnqDrop  = 1'b1
  } enq_kind_e;

  // active configuration, copied from the shadow set at a slot boundary
  typedef struct packed {
    port_mask_t out_enable;
    logic [NumClasses-1:0][TierWidth-1:0] class_tier;
    logic [NumClasses-1:0] lossless;
    logic [NumClasses-1:0][LenWidth-1:0] reserved_min;
    logic [RateShiftWidth-1:0] rate_shift;
    logic [CeilingWidth-1:0] length_ceiling;
    logic [RateWidth-1:0] rate_floor;
    logic [AgeWidth-1:0] age_limit;
    logic [NumClasses-1:0][QuantumWidth-1:0] drr_quantum;
    logic [NumClasses-1:0][AlphaWidth-1:0] alpha;
    logic [NumClasses-1:0][LenWidth-1:0] headroom;
    logic [LenWidth-1:0] xon_hysteresis;
    logic [NumClasses-1:0] mark_enable;
    logic [NumClasses-1:0][LenWidth-1:0] mark_min;
    logic [NumClasses-1:0][MarkSpanWidth-1:0] mark_span;
    logic [NumClasses-1:0][MarkPexpWidth-1:0] mark_pexp;
    logic [EgressMarkWidth-1:0] egress_mark;
  } cfg_t;

  // crc-16 over the fourteen leading header bytes, most significant bit first
  function automatic logic [CrcWidth-1:0] header_crc(input logic [HeaderWidth-1:0] header);
    logic [CrcWidth-1:0] crc;
    crc = CrcInit;
    for (int byte_index = 0; byte_index < HeaderBytes - 2; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        logic feedback;
        feedback = crc[CrcWidth-1] ^ header[8*byte_index+bit_index];
        crc = {crc[CrcWidth-2:0], 1'b0};
        if (feedback) crc = crc ^ CrcPoly;
      end
    end
    return crc;
  endfunction

  // leap-forward step of the marking generator, a(n + 521) = a(n + 32) ^ a(n), by its own degree
  function automatic mark_state_t mark_advance(input mark_state_t state);
    mark_state_t next;
    for (int k = 0; k < MarkLfsrDegree; k++) begin
      if (k + MarkLfsrTap < MarkLfsrDegree) next[k] = state[k] ^ state[k+MarkLfsrTap];
      else next[k] = state[k] ^ next[k+MarkLfsrTap-MarkLfsrDegree];
    end
    return next;
  endfunction

  // marking generator state after reset, bit k is bit (k mod 31) of the seed word
  localparam logic [30:0] MarkSeedWord = 31'h2B5C_39E7;

  function automatic mark_state_t mark_seed();
    mark_state_t seed;
    for (int k = 0; k < MarkLfsrDegree; k++) seed[k] = MarkSeedWord[k%31];
    return seed;
  endfunction

  function automatic phase_t read_phase(input int beat);
    return phase_t'((PhRead + beat) % SlotCycles);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
