// Novara-SPS register map

package nsp_reg_pkg;

  import nsp_pkg::*;

  localparam int unsigned RegAddrW = 16;

  // Identification and control
  localparam logic [RegAddrW-1:0] RegId = 16'h0000;
  localparam logic [RegAddrW-1:0] RegVersion = 16'h0004;
  localparam logic [RegAddrW-1:0] RegControl = 16'h0008;
  localparam logic [RegAddrW-1:0] RegStatus = 16'h000C;

  // Shadowed run-time configuration, applied at the frame boundary after COMMIT
  localparam logic [RegAddrW-1:0] RegMode = 16'h0010;
  localparam logic [RegAddrW-1:0] RegFrameGrains = 16'h0014;
  localparam logic [RegAddrW-1:0] RegFarShift = 16'h0018;
  localparam logic [RegAddrW-1:0] RegRfiClip = 16'h001C;
  localparam logic [RegAddrW-1:0] RegRfiShift = 16'h0020;
  localparam logic [RegAddrW-1:0] RegRfiSpread = 16'h0024;
  localparam logic [RegAddrW-1:0] RegRfiMask = 16'h0028;
  localparam logic [RegAddrW-1:0] RegCandThreshold = 16'h002C;
  localparam logic [RegAddrW-1:0] RegTrigThreshold = 16'h0030;
  localparam logic [RegAddrW-1:0] RegMinCount = 16'h0034;
  localparam logic [RegAddrW-1:0] RegLink = 16'h0038;
  localparam logic [RegAddrW-1:0] RegLinkWidth = 16'h003C;
  localparam logic [RegAddrW-1:0] RegNoiseVarSeed = 16'h0040;
  localparam logic [RegAddrW-1:0] RegNoiseMeanSeed = 16'h0044;
  localparam logic [RegAddrW-1:0] RegTrigHoldoff = 16'h0048;
  localparam logic [RegAddrW-1:0] RegDumpWindow = 16'h004C;
  localparam logic [RegAddrW-1:0] RegDataBaseLow = 16'h0050;
  localparam logic [RegAddrW-1:0] RegDataBaseHigh = 16'h0054;
  localparam logic [RegAddrW-1:0] RegBeamStrideLow = 16'h0058;
  localparam logic [RegAddrW-1:0] RegBeamStrideHigh = 16'h005C;

  // Beam enables, one bit per beam, shadowed
  localparam logic [RegAddrW-1:0] RegBeamEnable = 16'h0060;
  localparam int unsigned BeamEnableWords = 8;

  // Beam state access
  localparam logic [RegAddrW-1:0] RegBeamSelect = 16'h0080;
  localparam logic [RegAddrW-1:0] RegBeamState = 16'h0084;
  localparam logic [RegAddrW-1:0] RegBeamCommand = 16'h0088;
  localparam logic [RegAddrW-1:0] RegBeamPrimeStart = 16'h008C;

  // Fault handling limits
  localparam logic [RegAddrW-1:0] RegStallGrains = 16'h0090;
  localparam logic [RegAddrW-1:0] RegQuarGrains = 16'h0094;
  localparam logic [RegAddrW-1:0] RegErrLimit = 16'h0098;
  localparam logic [RegAddrW-1:0] RegLogSpanMax = 16'h009C;
  localparam logic [RegAddrW-1:0] RegFlushTimeout = 16'h00A0;
  localparam logic [RegAddrW-1:0] RegScrubInterval = 16'h00A4;
  localparam logic [RegAddrW-1:0] RegScrubWords = 16'h00A8;

  // Host ring
  localparam logic [RegAddrW-1:0] RegRingBaseLow = 16'h00B0;
  localparam logic [RegAddrW-1:0] RegRingBaseHigh = 16'h00B4;
  localparam logic [RegAddrW-1:0] RegRingSize = 16'h00B8;
  localparam logic [RegAddrW-1:0] RegRingReadIndex = 16'h00BC;
  localparam logic [RegAddrW-1:0] RegRingWriteIndex = 16'h00C0;
  localparam logic [RegAddrW-1:0] RegRingStatus = 16'h00C4;
  localparam logic [RegAddrW-1:0] RegRingRetries = 16'h00C8;

  // Interrupts
  localparam logic [RegAddrW-1:0] RegIrqStatus = 16'h00D0;
  localparam logic [RegAddrW-1:0] RegIrqEnable = 16'h00D4;
  localparam logic [RegAddrW-1:0] RegIrqRaw = 16'h00D8;

  // Error log queue
  localparam logic [RegAddrW-1:0] RegLogLevel = 16'h00E0;
  localparam logic [RegAddrW-1:0] RegLogWord0 = 16'h00E4;
  localparam logic [RegAddrW-1:0] RegLogWord1 = 16'h00E8;
  localparam logic [RegAddrW-1:0] RegLogWord2 = 16'h00EC;
  localparam logic [RegAddrW-1:0] RegLogWord3 = 16'h00F0;
  localparam logic [RegAddrW-1:0] RegLogPop = 16'h00F4;
  localparam logic [RegAddrW-1:0] RegLogOverflow = 16'h00F8;
  localparam logic [RegAddrW-1:0] RegLogClose = 16'h00FC;

  // Table windows
  localparam logic [RegAddrW-1:0] RegPlanAddress = 16'h0100;
  localparam logic [RegAddrW-1:0] RegPlanData = 16'h0104;
  localparam logic [RegAddrW-1:0] RegMaskAddress = 16'h0108;
  localparam logic [RegAddrW-1:0] RegMaskData = 16'h010C;
  localparam logic [RegAddrW-1:0] RegCounterSelect = 16'h0110;
  localparam logic [RegAddrW-1:0] RegCounterData = 16'h0114;

  // Identification values
  localparam logic [31:0] IdValue = 32'h4E53_5053;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // CONTROL fields
  localparam int unsigned ControlCommitBit = 0;

  // STATUS fields
  localparam int unsigned StatusInitDoneBit = 0;
  localparam int unsigned StatusCommitPendingBit = 1;
  localparam int unsigned StatusCommitBlockedBit = 2;
  localparam int unsigned StatusEpochLsb = 4;
  localparam int unsigned StatusPlanBusyLsb = 8;
  localparam int unsigned StatusEpochBusyLsb = 12;

  // MODE fields
  localparam int unsigned ModeBeamsLsb = 0;
  localparam int unsigned ModeChannelsLsb = 4;
  localparam int unsigned ModeDelayLsb = 8;
  localparam int unsigned ModeSpanLsb = 12;
  localparam int unsigned ModePlanBankBit = 16;

  // Two-field registers place the second field here
  localparam int unsigned HighHalfLsb = 16;
  localparam int unsigned RfiSpreadShiftLsb = 8;
  localparam int unsigned RfiSettleLsb = 16;
  localparam int unsigned SettleFieldW = 4;
  localparam int unsigned RfiMaskHoldLsb = 8;

  // Memory addresses are beat aligned
  localparam int unsigned AddrLowZeroW = 6;
  localparam int unsigned AddrHighW = AxiAddrW - 32;

  // PLAN_ADDRESS fields
  localparam int unsigned PlanWordLsb = 0;
  localparam int unsigned PlanWordW = 2;
  localparam int unsigned PlanIndexLsb = 2;
  localparam int unsigned PlanBankBit = 16;
  localparam int unsigned PlanWords = PlanEntryW / 32;

  // Host mask geometry
  localparam int unsigned MaskWords = MaxChannels / 32;
  localparam int unsigned MaskWordW = $clog2(MaskWords);

  // COUNTER_SELECT fields
  localparam int unsigned CounterBeamLsb = 0;
  localparam int unsigned CounterIndexLsb = 16;
  localparam int unsigned CounterIndexW = 8;

  // Fault limit field widths
  localparam int unsigned LimitW = 16;

  // Ring field widths
  localparam int unsigned RingIndexW = 24;
  localparam int unsigned RingRetriesW = 8;
  localparam int unsigned RingFaultBit = 0;

  // NOISE_MEAN_SEED fields
  localparam int unsigned NoiseShiftLsb = 16;
  localparam int unsigned NoiseShiftW = 8;
  localparam int unsigned NoiseSettleLsb = 24;

  // BEAM_COMMAND operations
  typedef enum logic [1:0] {
    BeamCommandNone       = 2'd0,
    BeamCommandQuarantine = 2'd1,
    BeamCommandRelease    = 2'd2
  } beam_command_e;

  // Interrupt sources
  localparam int unsigned IrqLogNotEmpty = 0;
  localparam int unsigned IrqLogOverflow = 1;
  localparam int unsigned IrqRingFault = 2;
  localparam int unsigned IrqQuarantine = 3;
  localparam int unsigned IrqCandOverflow = 4;
  localparam int unsigned IrqInitDone = 5;
  localparam int unsigned IrqCommitDone = 6;
  localparam int unsigned NumIrq = 7;

  // LOG_WORD fields
  localparam int unsigned LogKindLsb = 0;
  localparam int unsigned LogUnitLsb = 8;
  localparam int unsigned LogBeamLsb = 16;
  localparam int unsigned LogDetailLsb = 0;
  localparam int unsigned LogCountLsb = 16;
  localparam int unsigned LogDepth = 64;
  localparam int unsigned LogLevelW = $clog2(LogDepth + 1);

  // Open-entry store of the coalescing error log
  localparam int unsigned LogCountMax = 65535;

  typedef struct packed {
    error_kind_e kind;
    unit_e       unit;
  } log_pair_t;

  // Pairs of kind and unit that report against a beam. Pair p owns store entries p x MaxBeams
  // to p x MaxBeams + MaxBeams - 1, one per beam.
  localparam int unsigned LogBeamPairs = 32;
  localparam log_pair_t LogBeamPairTable[LogBeamPairs] = '{
      '{ErrCrc, UnitIngest},
      '{ErrHeader, UnitIngest},
      '{ErrLength, UnitIngest},
      '{ErrSeqJump, UnitIngest},
      '{ErrDuplicate, UnitIngest},
      '{ErrLate, UnitIngest},
      '{ErrGap, UnitIngest},
      '{ErrCorrectable, UnitIngest},
      '{ErrUncorrectable, UnitIngest},
      '{ErrCorrectable, UnitRfi},
      '{ErrUncorrectable, UnitRfi},
      '{ErrCorrectable, UnitLadder},
      '{ErrUncorrectable, UnitLadder},
      '{ErrCorrectable, UnitNear},
      '{ErrUncorrectable, UnitNear},
      '{ErrRegion, UnitNear},
      '{ErrCorrectable, UnitFar},
      '{ErrUncorrectable, UnitFar},
      '{ErrCorrectable, UnitMem},
      '{ErrUncorrectable, UnitMem},
      '{ErrReadResponse, UnitMem},
      '{ErrWriteResponse, UnitMem},
      '{ErrRegion, UnitMem},
      '{ErrCorrectable, UnitBoxcar},
      '{ErrUncorrectable, UnitBoxcar},
      '{ErrPrefixRestart, UnitBoxcar},
      '{ErrCorrectable, UnitCluster},
      '{ErrUncorrectable, UnitCluster},
      '{ErrRingWrite, UnitCand},
      '{ErrCandOverflow, UnitCand},
      '{ErrTriggerOverflow, UnitCand},
      '{ErrStall, UnitCtrl}
  };

  // Pairs that report with beam 0 only, one store entry each after the beam pairs. Scrub finds
  // are never kept, because each carries its own word address.
  localparam int unsigned LogPlainPairs = 2;
  localparam log_pair_t LogPlainPairTable[LogPlainPairs] = '{
      '{ErrCorrectable, UnitCtrl},
      '{ErrUncorrectable, UnitCtrl}
  };

  localparam int unsigned LogPlainBase = LogBeamPairs * MaxBeams;
  localparam int unsigned LogStoreDepth = LogPlainBase + LogPlainPairs;
  localparam int unsigned LogKeyW = $clog2(LogStoreDepth);

  // Closed or pending flag of a log store key. The scan sets a key's closed flag a cycle after its
  // push, so every read of the flag also takes the set still on its way.
  function automatic logic log_key_closed(logic flag, logic set_valid, logic [LogKeyW-1:0] set_key,
                                          logic [LogKeyW-1:0] key);
    return flag || (set_valid && set_key == key);
  endfunction

  // Detail of errors found in the control unit's own RAMs
  localparam int unsigned RamDetailTableLsb = 14;
  localparam int unsigned RamDetailAddrW = 14;

  typedef enum logic [1:0] {
    RamTablePlan0 = 2'd0,
    RamTablePlan1 = 2'd1,
    RamTableMask  = 2'd2,
    RamTableLog   = 2'd3
  } ram_table_e;

  // Counter window indexes
  typedef enum logic [CounterIndexW-1:0] {
    CountReceived        = 8'd0,
    CountFlaggedGap      = 8'd1,
    CountFlaggedReject   = 8'd2,
    CountFlaggedShort    = 8'd3,
    CountFlaggedOff      = 8'd4,
    CountFlaggedQuar     = 8'd5,
    CountDuplicate       = 8'd6,
    CountLate            = 8'd7,
    CountCrcFail         = 8'd8,
    CountHeaderFail      = 8'd9,
    CountDroppedOff      = 8'd10,
    CountExcised         = 8'd16,
    CountMasked          = 8'd17,
    CountSaturated       = 8'd32,
    CountMinCountMiss    = 8'd48,
    CountCandOverflow    = 8'd64,
    CountTriggerOverflow = 8'd65,
    CountTriggerHoldoff  = 8'd66,
    CountCandidates      = 8'd67,
    CountTriggers        = 8'd68
  } counter_e;

  // Counter read port latency, select to data
  localparam int unsigned CounterLatency = 2;

  // Beam lookup latency, query to reply
  localparam int unsigned BeamLookupLatency = 3;

  // Plan and mask read latency, request to data
  localparam int unsigned TableReadLatency = 3;
  localparam int unsigned PlanDepth = 2 ** PlanIndexW;

  // Configuration at reset
  localparam logic [3:0] ResetBeamsLog2 = 4'd0;
  localparam logic [3:0] ResetChannelsLog2 = 4'd6;
  localparam logic [3:0] ResetDelayLog2 = 4'd6;
  localparam logic [15:0] ResetFrameGrains = 16'd16;

  localparam config_t ConfigReset = '{
      beams_log2: ResetBeamsLog2,
      channels_log2: ResetChannelsLog2,
      delay_log2: ResetDelayLog2,
      span: Span8,
      default: '0
  };

  // Fault limits at reset
  localparam logic [LimitW-1:0] ResetStallGrains = 16'd8;
  localparam logic [LimitW-1:0] ResetQuarGrains = 16'd64;
  localparam logic [LimitW-1:0] ResetErrLimit = 16'd16;
  localparam logic [LimitW-1:0] ResetLogSpanMax = 16'd16;
  localparam logic [31:0] ResetFlushTimeout = 32'h0010_0000;
  localparam logic [31:0] ResetScrubInterval = 32'h0000_1000;
  localparam logic [RingRetriesW-1:0] ResetRingRetries = 8'd4;

  // Beam state lookup, from ingest
  typedef struct packed {
    logic              valid;
    logic [BeamW-1:0]  beam;
    logic [GrainW-1:0] grain;
  } beam_query_t;

  // Beam state reply, BeamLookupLatency cycles after the query
  typedef struct packed {
    logic              valid;
    beam_state_e       state;
    logic [GrainW-1:0] prime_start;
  } beam_reply_t;

  // Plan-bank read, from the transform engines
  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [PlanIndexW-1:0] index;
  } plan_read_t;

  // Host-mask read, from the RFI unit
  typedef struct packed {
    logic                 valid;
    logic [EpochW-1:0]    epoch;
    logic [MaskWordW-1:0] word;
  } mask_read_t;

  // Counter read, to every unit
  typedef struct packed {
    logic                     valid;
    logic [BeamW-1:0]         beam;
    logic [CounterIndexW-1:0] index;
  } counter_read_t;

  // Host-ring settings, to the candidate writer
  typedef struct packed {
    logic [AxiAddrW-1:0]     base;
    logic [RingIndexW-1:0]   size;
    logic [RingIndexW-1:0]   read_index;
    logic [RingRetriesW-1:0] retries;
  } ring_config_t;

  // Fault handling limits, to the beam state machine and scrub
  typedef struct packed {
    logic [LimitW-1:0] stall_grains;
    logic [LimitW-1:0] quar_grains;
    logic [LimitW-1:0] err_limit;
    logic [LimitW-1:0] log_span_max;
    logic [31:0]       flush_timeout;
    logic [31:0]       scrub_interval;
  } fault_limits_t;

  // Coalesced error log entry
  typedef struct packed {
    error_kind_e        kind;
    unit_e              unit;
    logic [BeamW-1:0]   beam;
    logic [GrainW-1:0]  first;
    logic [GrainW-1:0]  last;
    logic [15:0]        count;
    logic [DetailW-1:0] detail;
  } log_entry_t;

  // Host command to one beam, from BEAM_COMMAND
  typedef struct packed {
    logic             valid;
    beam_command_e    command;
    logic [BeamW-1:0] beam;
  } beam_command_t;

  // Patrol scrub targets: the unit groups, then the control unit's plan banks, host mask and
  // open-entry store of the error log
  localparam int unsigned ScrubTargetPlan = NumScrubGroups;
  localparam int unsigned ScrubTargetMask = NumScrubGroups + 1;
  localparam int unsigned ScrubTargetLog = NumScrubGroups + 2;
  localparam int unsigned NumScrubTargets = NumScrubGroups + 3;

endpackage
