// Novara-SPS register map

package nsp_reg_pkg;

  localparam int unsigned RegAddrW = 16;

  // Identification and control
  localparam logic [RegAddrW-1:0] RegId             = 16'h0000;
  localparam logic [RegAddrW-1:0] RegVersion        = 16'h0004;
  localparam logic [RegAddrW-1:0] RegControl        = 16'h0008;
  localparam logic [RegAddrW-1:0] RegStatus         = 16'h000C;

  // Shadowed run-time configuration, applied at the frame boundary after COMMIT
  localparam logic [RegAddrW-1:0] RegMode           = 16'h0010;
  localparam logic [RegAddrW-1:0] RegFrameGrains    = 16'h0014;
  localparam logic [RegAddrW-1:0] RegFarShift       = 16'h0018;
  localparam logic [RegAddrW-1:0] RegRfiClip        = 16'h001C;
  localparam logic [RegAddrW-1:0] RegRfiShift       = 16'h0020;
  localparam logic [RegAddrW-1:0] RegRfiSpread      = 16'h0024;
  localparam logic [RegAddrW-1:0] RegRfiMask        = 16'h0028;
  localparam logic [RegAddrW-1:0] RegCandThreshold  = 16'h002C;
  localparam logic [RegAddrW-1:0] RegTrigThreshold  = 16'h0030;
  localparam logic [RegAddrW-1:0] RegMinCount       = 16'h0034;
  localparam logic [RegAddrW-1:0] RegLink           = 16'h0038;
  localparam logic [RegAddrW-1:0] RegLinkWidth      = 16'h003C;
  localparam logic [RegAddrW-1:0] RegNoiseVarSeed   = 16'h0040;
  localparam logic [RegAddrW-1:0] RegNoiseMeanSeed  = 16'h0044;
  localparam logic [RegAddrW-1:0] RegTrigHoldoff    = 16'h0048;
  localparam logic [RegAddrW-1:0] RegDumpWindow     = 16'h004C;
  localparam logic [RegAddrW-1:0] RegDataBaseLow    = 16'h0050;
  localparam logic [RegAddrW-1:0] RegDataBaseHigh   = 16'h0054;
  localparam logic [RegAddrW-1:0] RegBeamStrideLow  = 16'h0058;
  localparam logic [RegAddrW-1:0] RegBeamStrideHigh = 16'h005C;

  // Beam enables, one bit per beam, eight words
  localparam logic [RegAddrW-1:0] RegBeamEnable     = 16'h0060;
  localparam int unsigned BeamEnableWords = 8;

  // Beam state access
  localparam logic [RegAddrW-1:0] RegBeamSelect     = 16'h0080;
  localparam logic [RegAddrW-1:0] RegBeamState      = 16'h0084;
  localparam logic [RegAddrW-1:0] RegBeamCommand    = 16'h0088;

  // Fault handling limits (immediate)
  localparam logic [RegAddrW-1:0] RegStallGrains    = 16'h0090;
  localparam logic [RegAddrW-1:0] RegQuarGrains     = 16'h0094;
  localparam logic [RegAddrW-1:0] RegErrLimit       = 16'h0098;
  localparam logic [RegAddrW-1:0] RegLogSpanMax     = 16'h009C;
  localparam logic [RegAddrW-1:0] RegFlushTimeout   = 16'h00A0;
  localparam logic [RegAddrW-1:0] RegScrubInterval  = 16'h00A4;

  // Host ring
  localparam logic [RegAddrW-1:0] RegRingBaseLow    = 16'h00B0;
  localparam logic [RegAddrW-1:0] RegRingBaseHigh   = 16'h00B4;
  localparam logic [RegAddrW-1:0] RegRingSize       = 16'h00B8;
  localparam logic [RegAddrW-1:0] RegRingReadIndex  = 16'h00BC;
  localparam logic [RegAddrW-1:0] RegRingWriteIndex = 16'h00C0;
  localparam logic [RegAddrW-1:0] RegRingStatus     = 16'h00C4;
  localparam logic [RegAddrW-1:0] RegRingRetries    = 16'h00C8;

  // Interrupts
  localparam logic [RegAddrW-1:0] RegIrqStatus      = 16'h00D0;
  localparam logic [RegAddrW-1:0] RegIrqEnable      = 16'h00D4;
  localparam logic [RegAddrW-1:0] RegIrqRaw         = 16'h00D8;

  // Error log queue
  localparam logic [RegAddrW-1:0] RegLogLevel       = 16'h00E0;
  localparam logic [RegAddrW-1:0] RegLogWord0       = 16'h00E4;
  localparam logic [RegAddrW-1:0] RegLogWord1       = 16'h00E8;
  localparam logic [RegAddrW-1:0] RegLogWord2       = 16'h00EC;
  localparam logic [RegAddrW-1:0] RegLogWord3       = 16'h00F0;
  localparam logic [RegAddrW-1:0] RegLogPop         = 16'h00F4;
  localparam logic [RegAddrW-1:0] RegLogOverflow    = 16'h00F8;

  // Table windows
  localparam logic [RegAddrW-1:0] RegPlanAddress    = 16'h0100;
  localparam logic [RegAddrW-1:0] RegPlanData       = 16'h0104;
  localparam logic [RegAddrW-1:0] RegMaskAddress    = 16'h0108;
  localparam logic [RegAddrW-1:0] RegMaskData       = 16'h010C;
  localparam logic [RegAddrW-1:0] RegCounterSelect  = 16'h0110;
  localparam logic [RegAddrW-1:0] RegCounterData    = 16'h0114;

  // Identification values
  localparam logic [31:0] IdValue      = 32'h4E53_5053;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // CONTROL fields
  localparam int unsigned ControlCommitBit = 0;

  // STATUS fields
  localparam int unsigned StatusInitDoneBit      = 0;
  localparam int unsigned StatusCommitPendingBit = 1;
  localparam int unsigned StatusEpochLsb         = 4;
  localparam int unsigned StatusPlanBusyLsb      = 8;

  // MODE fields
  localparam int unsigned ModeBeamsLsb    = 0;
  localparam int unsigned ModeChannelsLsb = 4;
  localparam int unsigned ModeDelayLsb    = 8;
  localparam int unsigned ModeSpanLsb     = 12;
  localparam int unsigned ModePlanBankBit = 16;

  // BEAM_COMMAND operations
  typedef enum logic [1:0] {
    BeamCommandNone       = 2'd0,
    BeamCommandQuarantine = 2'd1,
    BeamCommandRelease    = 2'd2
  } beam_command_e;

  // Interrupt sources
  localparam int unsigned IrqLogNotEmpty  = 0;
  localparam int unsigned IrqLogOverflow  = 1;
  localparam int unsigned IrqRingFault    = 2;
  localparam int unsigned IrqQuarantine   = 3;
  localparam int unsigned IrqCandOverflow = 4;
  localparam int unsigned IrqInitDone     = 5;
  localparam int unsigned IrqCommitDone   = 6;
  localparam int unsigned NumIrq          = 7;

  // Counter window selects
  localparam int unsigned CounterBeamLsb = 0;
  localparam int unsigned CounterIndexLsb = 16;

  typedef enum logic [7:0] {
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

endpackage
