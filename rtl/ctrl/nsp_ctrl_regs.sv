// Control register file

`include "nsp_assert.svh"

module nsp_ctrl_regs
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                  request_valid_i,
    input  logic                  request_write_i,
    input  logic [  ApbAddrW-1:0] request_addr_i,
    input  logic [  ApbDataW-1:0] request_wdata_i,
    input  logic [ApbDataW/8-1:0] request_strb_i,
    output logic                  response_valid_o,
    output logic [  ApbDataW-1:0] response_rdata_o,
    output logic                  response_error_o,

    // Shadow configuration and commit
    output config_t                 shadow_config_o,
    output logic    [         15:0] shadow_frame_grains_o,
    output logic    [ MaxBeams-1:0] shadow_enable_o,
    output logic                    commit_request_o,
    input  logic                    commit_pending_i,
    input  logic                    commit_blocked_i,
    input  logic    [   EpochW-1:0] epoch_i,
    input  logic    [          1:0] plan_busy_i,
    input  logic    [NumEpochs-1:0] epoch_busy_i,
    input  logic                    init_done_i,

    // Plan window
    output logic                  plan_request_o,
    output logic                  plan_write_o,
    output logic                  plan_bank_o,
    output logic [PlanIndexW-1:0] plan_index_o,
    output logic [ PlanWordW-1:0] plan_word_o,
    output logic [  ApbDataW-1:0] plan_wdata_o,
    input  logic                  plan_done_i,
    input  logic [  ApbDataW-1:0] plan_rdata_i,
    input  logic                  plan_error_i,

    // Mask window
    output logic                 mask_request_o,
    output logic                 mask_write_o,
    output logic [MaskWordW-1:0] mask_word_o,
    output logic [ ApbDataW-1:0] mask_wdata_o,
    input  logic                 mask_done_i,
    input  logic [ ApbDataW-1:0] mask_rdata_i,
    input  logic                 mask_error_i,

    // Counter window
    output counter_read_t        counter_read_o,
    input  logic          [31:0] counter_data_i,

    // Beam state window
    output logic                     beam_request_o,
    output logic        [ BeamW-1:0] beam_select_o,
    input  logic                     beam_done_i,
    input  beam_state_e              beam_state_i,
    input  logic        [GrainW-1:0] beam_prime_start_i,

    // Error log queue
    input  logic                                  log_valid_i,
    input  error_event_t                          log_head_i,
    input  logic         [$clog2(LogDepth+1)-1:0] log_level_i,
    input  logic         [                  31:0] log_overflow_i,
    output logic                                  log_pop_o,
    output logic                                  log_overflow_clear_o,

    // Host ring
    output ring_config_t                  ring_config_o,
    input  logic         [RingIndexW-1:0] ring_write_index_i,
    input  logic                          ring_fault_i,
    output logic                          ring_clear_o,

    // Fault limits
    output fault_limits_t fault_limits_o,

    // Interrupts
    input  logic [NumIrq-1:0] irq_raw_i,
    output logic              irq_o
);

  typedef enum logic [2:0] {
    StateIdle,
    StatePlan,
    StateMask,
    StateCounter,
    StateBeam
  } state_e;

  localparam int unsigned CounterWaitW = $clog2(CounterLatency + 1);
  localparam int unsigned BeamsLog2Max = $clog2(MaxBeams);
  localparam int unsigned ChannelsLog2Max = $clog2(MaxChannels);
  localparam int unsigned ChannelsLog2Min = $clog2(MinChannels);
  localparam int unsigned DelayLog2Max = $clog2(MaxDelay);
  localparam int unsigned DelayLog2Min = $clog2(MinDelay);
  localparam int unsigned BeamChannelsLog2Max = $clog2(MaxBeamChannels);

  state_e state_q;
  state_e state_d;

  config_t shadow_q;
  config_t shadow_d;
  logic [15:0] frame_grains_q;
  logic [15:0] frame_grains_d;
  logic [MaxBeams-1:0] enable_q;
  logic [MaxBeams-1:0] enable_d;
  logic [BeamW-1:0] beam_select_q;
  logic [BeamW-1:0] beam_select_d;
  fault_limits_t limits_q;
  fault_limits_t limits_d;
  ring_config_t ring_q;
  ring_config_t ring_d;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_status_d;
  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_enable_d;
  logic irq_q;
  logic plan_bank_q;
  logic plan_bank_d;
  logic [PlanIndexW-1:0] plan_index_q;
  logic [PlanIndexW-1:0] plan_index_d;
  logic [PlanWordW-1:0] plan_word_q;
  logic [PlanWordW-1:0] plan_word_d;
  logic [MaskWordW-1:0] mask_word_q;
  logic [MaskWordW-1:0] mask_word_d;
  logic [BeamW-1:0] counter_beam_q;
  logic [BeamW-1:0] counter_beam_d;
  logic [CounterIndexW-1:0] counter_index_q;
  logic [CounterIndexW-1:0] counter_index_d;
  logic [CounterWaitW-1:0] counter_wait_q;
  logic [CounterWaitW-1:0] counter_wait_d;
  logic beam_prime_read_q;
  logic beam_prime_read_d;

  logic plan_request_q;
  logic plan_request_d;
  logic plan_write_q;
  logic plan_write_d;
  logic [ApbDataW-1:0] plan_wdata_q;
  logic mask_request_q;
  logic mask_request_d;
  logic mask_write_q;
  logic mask_write_d;
  logic [ApbDataW-1:0] mask_wdata_q;
  logic counter_request_q;
  logic counter_request_d;
  logic beam_request_q;
  logic beam_request_d;

  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] image;
  logic [ApbDataW-1:0] merged;
  logic [ApbDataW-1:0] written_ones;
  logic mapped;
  logic shadowed;
  logic full_strobe;
  logic mode_legal;
  logic counter_legal;
  logic plan_index_legal;
  logic [$clog2(BeamEnableWords)-1:0] enable_word;

  logic commit_request;
  logic log_pop;
  logic log_overflow_clear;
  logic ring_clear;
  logic [NumIrq-1:0] irq_clear;

  // Expand byte strobes
  always_comb begin
    for (int unsigned i = 0; i < ApbDataW / 8; i++) begin
      byte_mask[8*i+:8] = {8{request_strb_i[i]}};
    end
  end

  assign full_strobe = &request_strb_i;
  assign enable_word = request_addr_i[2+:$clog2(BeamEnableWords)];

  // Check the mode before a commit
  always_comb begin
    mode_legal = 1'b1;
    if (32'(shadow_q.beams_log2) > BeamsLog2Max) mode_legal = 1'b0;
    if (32'(shadow_q.channels_log2) > ChannelsLog2Max) mode_legal = 1'b0;
    if (32'(shadow_q.channels_log2) < ChannelsLog2Min) mode_legal = 1'b0;
    if (32'(shadow_q.delay_log2) > DelayLog2Max) mode_legal = 1'b0;
    if (32'(shadow_q.delay_log2) < DelayLog2Min) mode_legal = 1'b0;
    if (32'(shadow_q.beams_log2) + 32'(shadow_q.channels_log2) > BeamChannelsLog2Max) begin
      mode_legal = 1'b0;
    end
    if (shadow_q.span > Span32) mode_legal = 1'b0;
    if (frame_grains_q == '0) mode_legal = 1'b0;
  end

  // Check the counter index
  always_comb begin
    case (counter_e'(counter_index_q))
      CountReceived,
      CountFlaggedGap,
      CountFlaggedReject,
      CountFlaggedShort,
      CountFlaggedOff,
      CountFlaggedQuar,
      CountDuplicate,
      CountLate,
      CountCrcFail,
      CountHeaderFail,
      CountDroppedOff,
      CountExcised,
      CountMasked,
      CountSaturated,
      CountMinCountMiss,
      CountCandOverflow,
      CountTriggerOverflow,
      CountTriggerHoldoff,
      CountCandidates,
      CountTriggers:
      counter_legal = 1'b1;
      default: counter_legal = 1'b0;
    endcase
  end

  assign plan_index_legal = 32'(plan_index_q) < MaxPlanEntries;

  // Read every plain register
  always_comb begin
    image = '0;
    mapped = 1'b1;
    shadowed = 1'b0;
    unique case (request_addr_i)
      RegId: image = IdValue;
      RegVersion: image = VersionValue;
      RegControl: image = '0;
      RegStatus: begin
        image[StatusInitDoneBit] = init_done_i;
        image[StatusCommitPendingBit] = commit_pending_i;
        image[StatusCommitBlockedBit] = commit_blocked_i;
        image[StatusEpochLsb+:EpochW] = epoch_i;
        image[StatusPlanBusyLsb+:2] = plan_busy_i;
        image[StatusEpochBusyLsb+:NumEpochs] = epoch_busy_i;
      end
      RegMode: begin
        shadowed = 1'b1;
        image[ModeBeamsLsb+:4] = shadow_q.beams_log2;
        image[ModeChannelsLsb+:4] = shadow_q.channels_log2;
        image[ModeDelayLsb+:4] = shadow_q.delay_log2;
        image[ModeSpanLsb+:2] = shadow_q.span;
        image[ModePlanBankBit] = shadow_q.plan_bank;
      end
      RegFrameGrains: begin
        shadowed = 1'b1;
        image[15:0] = frame_grains_q;
      end
      RegFarShift: begin
        shadowed = 1'b1;
        image[FarShiftW-1:0] = shadow_q.far_shift;
      end
      RegRfiClip: begin
        shadowed = 1'b1;
        image[15:0] = shadow_q.clip_threshold;
      end
      RegRfiShift: begin
        shadowed = 1'b1;
        image[7:0] = shadow_q.mean_shift;
        image[RfiSpreadShiftLsb+:8] = shadow_q.spread_shift;
      end
      RegRfiSpread: begin
        shadowed = 1'b1;
        image[15:0] = shadow_q.spread_low;
        image[HighHalfLsb+:16] = shadow_q.spread_high;
      end
      RegRfiMask: begin
        shadowed = 1'b1;
        image[7:0] = shadow_q.excision_limit;
        image[RfiMaskHoldLsb+:8] = shadow_q.mask_hold;
      end
      RegCandThreshold: begin
        shadowed = 1'b1;
        image[SnrW-1:0] = shadow_q.cand_threshold;
      end
      RegTrigThreshold: begin
        shadowed = 1'b1;
        image[SnrW-1:0] = shadow_q.trigger_threshold;
      end
      RegMinCount: begin
        shadowed = 1'b1;
        image[CountW-1:0] = shadow_q.min_count;
      end
      RegLink: begin
        shadowed = 1'b1;
        image[15:0] = shadow_q.link_sweep;
        image[HighHalfLsb+:16] = shadow_q.link_time;
      end
      RegLinkWidth: begin
        shadowed   = 1'b1;
        image[3:0] = shadow_q.link_width;
      end
      RegNoiseVarSeed: begin
        shadowed = 1'b1;
        image = shadow_q.noise_var_seed;
      end
      RegNoiseMeanSeed: begin
        shadowed = 1'b1;
        image[15:0] = shadow_q.noise_mean_seed;
        image[NoiseShiftLsb+:NoiseShiftW] = shadow_q.noise_shift;
      end
      RegTrigHoldoff: begin
        shadowed = 1'b1;
        image[15:0] = shadow_q.trigger_holdoff;
      end
      RegDumpWindow: begin
        shadowed = 1'b1;
        image[15:0] = shadow_q.dump_pre;
        image[HighHalfLsb+:16] = shadow_q.dump_post;
      end
      RegDataBaseLow: begin
        shadowed = 1'b1;
        image[31:AddrLowZeroW] = shadow_q.data_base[31:AddrLowZeroW];
      end
      RegDataBaseHigh: begin
        shadowed = 1'b1;
        image[AddrHighW-1:0] = shadow_q.data_base[AxiAddrW-1:32];
      end
      RegBeamStrideLow: begin
        shadowed = 1'b1;
        image[31:AddrLowZeroW] = shadow_q.beam_stride[31:AddrLowZeroW];
      end
      RegBeamStrideHigh: begin
        shadowed = 1'b1;
        image[AddrHighW-1:0] = shadow_q.beam_stride[AxiAddrW-1:32];
      end
      RegBeamEnable,
      RegBeamEnable + 16'h04,
      RegBeamEnable + 16'h08,
      RegBeamEnable + 16'h0C,
      RegBeamEnable + 16'h10,
      RegBeamEnable + 16'h14,
      RegBeamEnable + 16'h18,
      RegBeamEnable + 16'h1C: begin
        shadowed = 1'b1;
        for (int b = 0; b < 32; b++) begin
          if (32'(enable_word) * 32 + b < MaxBeams) begin
            image[b] = enable_q[32*32'(enable_word)+b];
          end
        end
      end
      RegBeamSelect: image[BeamW-1:0] = beam_select_q;
      RegBeamState: image = '0;
      RegBeamCommand: image = '0;
      RegBeamPrimeStart: image = '0;
      RegStallGrains: image[LimitW-1:0] = limits_q.stall_grains;
      RegQuarGrains: image[LimitW-1:0] = limits_q.quar_grains;
      RegErrLimit: image[LimitW-1:0] = limits_q.err_limit;
      RegLogSpanMax: image[LimitW-1:0] = limits_q.log_span_max;
      RegFlushTimeout: image = limits_q.flush_timeout;
      RegScrubInterval: image = limits_q.scrub_interval;
      RegRingBaseLow: image[31:AddrLowZeroW] = ring_q.base[31:AddrLowZeroW];
      RegRingBaseHigh: image[AddrHighW-1:0] = ring_q.base[AxiAddrW-1:32];
      RegRingSize: image[RingIndexW-1:0] = ring_q.size;
      RegRingReadIndex: image[RingIndexW-1:0] = ring_q.read_index;
      RegRingWriteIndex: image[RingIndexW-1:0] = ring_write_index_i;
      RegRingStatus: image[RingFaultBit] = ring_fault_i;
      RegRingRetries: image[RingRetriesW-1:0] = ring_q.retries;
      RegIrqStatus: image[NumIrq-1:0] = irq_status_q;
      RegIrqEnable: image[NumIrq-1:0] = irq_enable_q;
      RegIrqRaw: image[NumIrq-1:0] = irq_raw_i;
      RegLogLevel: image[$clog2(LogDepth+1)-1:0] = log_level_i;
      RegLogWord0: begin
        if (log_valid_i) begin
          image[LogKindLsb+:5] = log_head_i.kind;
          image[LogUnitLsb+:4] = log_head_i.unit;
          image[LogBeamLsb+:BeamW] = log_head_i.beam;
        end
      end
      RegLogWord1: image = log_valid_i ? log_head_i.grain : '0;
      RegLogWord2: image = log_valid_i ? log_head_i.grain : '0;
      RegLogWord3: begin
        if (log_valid_i) begin
          image[LogDetailLsb+:DetailW] = log_head_i.detail;
          image[LogCountLsb+:16] = 16'd1;
        end
      end
      RegLogPop: image = '0;
      RegLogOverflow: image = log_overflow_i;
      RegPlanAddress: begin
        image[PlanWordLsb+:PlanWordW] = plan_word_q;
        image[PlanIndexLsb+:PlanIndexW] = plan_index_q;
        image[PlanBankBit] = plan_bank_q;
      end
      RegPlanData: image = '0;
      RegMaskAddress: image[MaskWordW-1:0] = mask_word_q;
      RegMaskData: image = '0;
      RegCounterSelect: begin
        image[CounterBeamLsb+:BeamW] = counter_beam_q;
        image[CounterIndexLsb+:CounterIndexW] = counter_index_q;
      end
      RegCounterData: image = '0;
      default: mapped = 1'b0;
    endcase
  end

  assign merged = (image & ~byte_mask) | (request_wdata_i & byte_mask);
  assign written_ones = request_wdata_i & byte_mask;

  // Decode one access
  always_comb begin
    state_d = state_q;
    shadow_d = shadow_q;
    frame_grains_d = frame_grains_q;
    enable_d = enable_q;
    beam_select_d = beam_select_q;
    limits_d = limits_q;
    ring_d = ring_q;
    irq_enable_d = irq_enable_q;
    plan_bank_d = plan_bank_q;
    plan_index_d = plan_index_q;
    plan_word_d = plan_word_q;
    mask_word_d = mask_word_q;
    counter_beam_d = counter_beam_q;
    counter_index_d = counter_index_q;
    counter_wait_d = counter_wait_q;
    beam_prime_read_d = beam_prime_read_q;
    plan_request_d = 1'b0;
    plan_write_d = plan_write_q;
    mask_request_d = 1'b0;
    mask_write_d = mask_write_q;
    counter_request_d = 1'b0;
    beam_request_d = 1'b0;
    commit_request = 1'b0;
    log_pop = 1'b0;
    log_overflow_clear = 1'b0;
    ring_clear = 1'b0;
    irq_clear = '0;
    response_valid_o = 1'b0;
    response_rdata_o = '0;
    response_error_o = 1'b0;

    unique case (state_q)
      StateIdle: begin
        if (request_valid_i) begin
          response_valid_o = 1'b1;
          response_rdata_o = request_write_i ? '0 : image;
          if (!mapped) begin
            response_error_o = 1'b1;
          end else if (shadowed && request_write_i && commit_pending_i) begin
            // Refuse shadow writes so the pending commit applies exactly what it was given
            response_error_o = 1'b1;
          end else if (request_addr_i == RegPlanData) begin
            response_valid_o = 1'b0;
            if (!init_done_i || !plan_index_legal
                || (request_write_i && (!full_strobe || plan_busy_i[plan_bank_q]))) begin
              response_valid_o = 1'b1;
              response_error_o = 1'b1;
            end else begin
              plan_request_d = 1'b1;
              plan_write_d = request_write_i;
              state_d = StatePlan;
            end
          end else if (request_addr_i == RegMaskData) begin
            response_valid_o = 1'b0;
            if (!init_done_i || (request_write_i && (!full_strobe || commit_pending_i))) begin
              response_valid_o = 1'b1;
              response_error_o = 1'b1;
            end else begin
              mask_request_d = 1'b1;
              mask_write_d = request_write_i;
              state_d = StateMask;
            end
          end else if (request_addr_i == RegCounterData) begin
            if (!request_write_i) begin
              response_valid_o = 1'b0;
              if (!init_done_i || !counter_legal) begin
                response_valid_o = 1'b1;
                response_error_o = 1'b1;
              end else begin
                counter_request_d = 1'b1;
                counter_wait_d = CounterWaitW'(CounterLatency);
                state_d = StateCounter;
              end
            end
          end else if (!request_write_i
                       && (request_addr_i == RegBeamState
                           || request_addr_i == RegBeamPrimeStart)) begin
            response_valid_o = 1'b0;
            beam_request_d = 1'b1;
            beam_prime_read_d = request_addr_i == RegBeamPrimeStart;
            state_d = StateBeam;
          end else if (request_write_i) begin
            unique case (request_addr_i)
              RegControl: begin
                if (written_ones[ControlCommitBit] && !commit_pending_i) begin
                  if (mode_legal) begin
                    commit_request = 1'b1;
                  end else begin
                    response_error_o = 1'b1;
                  end
                end
              end
              RegMode: begin
                shadow_d.beams_log2 = merged[ModeBeamsLsb+:4];
                shadow_d.channels_log2 = merged[ModeChannelsLsb+:4];
                shadow_d.delay_log2 = merged[ModeDelayLsb+:4];
                shadow_d.span = span_e'(merged[ModeSpanLsb+:2]);
                shadow_d.plan_bank = merged[ModePlanBankBit];
              end
              RegFrameGrains: frame_grains_d = merged[15:0];
              RegFarShift: shadow_d.far_shift = merged[FarShiftW-1:0];
              RegRfiClip: shadow_d.clip_threshold = merged[15:0];
              RegRfiShift: begin
                shadow_d.mean_shift   = merged[7:0];
                shadow_d.spread_shift = merged[RfiSpreadShiftLsb+:8];
              end
              RegRfiSpread: begin
                shadow_d.spread_low  = merged[15:0];
                shadow_d.spread_high = merged[HighHalfLsb+:16];
              end
              RegRfiMask: begin
                shadow_d.excision_limit = merged[7:0];
                shadow_d.mask_hold = merged[RfiMaskHoldLsb+:8];
              end
              RegCandThreshold: shadow_d.cand_threshold = merged[SnrW-1:0];
              RegTrigThreshold: shadow_d.trigger_threshold = merged[SnrW-1:0];
              RegMinCount: shadow_d.min_count = merged[CountW-1:0];
              RegLink: begin
                shadow_d.link_sweep = merged[15:0];
                shadow_d.link_time  = merged[HighHalfLsb+:16];
              end
              RegLinkWidth: shadow_d.link_width = merged[3:0];
              RegNoiseVarSeed: shadow_d.noise_var_seed = merged;
              RegNoiseMeanSeed: begin
                shadow_d.noise_mean_seed = merged[15:0];
                shadow_d.noise_shift = merged[NoiseShiftLsb+:NoiseShiftW];
              end
              RegTrigHoldoff: shadow_d.trigger_holdoff = merged[15:0];
              RegDumpWindow: begin
                shadow_d.dump_pre  = merged[15:0];
                shadow_d.dump_post = merged[HighHalfLsb+:16];
              end
              RegDataBaseLow:
              shadow_d.data_base[31:0] = {merged[31:AddrLowZeroW], AddrLowZeroW'(0)};
              RegDataBaseHigh: shadow_d.data_base[AxiAddrW-1:32] = merged[AddrHighW-1:0];
              RegBeamStrideLow: begin
                shadow_d.beam_stride[31:0] = {merged[31:AddrLowZeroW], AddrLowZeroW'(0)};
              end
              RegBeamStrideHigh: shadow_d.beam_stride[AxiAddrW-1:32] = merged[AddrHighW-1:0];
              RegBeamEnable,
              RegBeamEnable + 16'h04,
              RegBeamEnable + 16'h08,
              RegBeamEnable + 16'h0C,
              RegBeamEnable + 16'h10,
              RegBeamEnable + 16'h14,
              RegBeamEnable + 16'h18,
              RegBeamEnable + 16'h1C: begin
                for (int b = 0; b < 32; b++) begin
                  if (32'(enable_word) * 32 + b < MaxBeams) begin
                    enable_d[32*32'(enable_word)+b] = merged[b];
                  end
                end
              end
              RegBeamSelect: beam_select_d = merged[BeamW-1:0];
              RegStallGrains: limits_d.stall_grains = merged[LimitW-1:0];
              RegQuarGrains: limits_d.quar_grains = merged[LimitW-1:0];
              RegErrLimit: limits_d.err_limit = merged[LimitW-1:0];
              RegLogSpanMax: limits_d.log_span_max = merged[LimitW-1:0];
              RegFlushTimeout: limits_d.flush_timeout = merged;
              RegScrubInterval: limits_d.scrub_interval = merged;
              RegRingBaseLow: ring_d.base[31:0] = {merged[31:AddrLowZeroW], AddrLowZeroW'(0)};
              RegRingBaseHigh: ring_d.base[AxiAddrW-1:32] = merged[AddrHighW-1:0];
              RegRingSize: ring_d.size = merged[RingIndexW-1:0];
              RegRingReadIndex: ring_d.read_index = merged[RingIndexW-1:0];
              RegRingStatus: ring_clear = written_ones[RingFaultBit];
              RegRingRetries: ring_d.retries = merged[RingRetriesW-1:0];
              RegIrqStatus: irq_clear = written_ones[NumIrq-1:0];
              RegIrqEnable: irq_enable_d = merged[NumIrq-1:0];
              RegLogPop: log_pop = log_valid_i;
              RegLogOverflow: log_overflow_clear = 1'b1;
              RegPlanAddress: begin
                plan_word_d  = merged[PlanWordLsb+:PlanWordW];
                plan_index_d = merged[PlanIndexLsb+:PlanIndexW];
                plan_bank_d  = merged[PlanBankBit];
              end
              RegMaskAddress: mask_word_d = merged[MaskWordW-1:0];
              RegCounterSelect: begin
                counter_beam_d  = merged[CounterBeamLsb+:BeamW];
                counter_index_d = merged[CounterIndexLsb+:CounterIndexW];
              end
              default: ;
            endcase
          end
        end
      end

      StatePlan: begin
        if (plan_done_i) begin
          response_valid_o = 1'b1;
          response_rdata_o = plan_write_q ? '0 : plan_rdata_i;
          response_error_o = plan_error_i;
          {plan_index_d, plan_word_d} = {plan_index_q, plan_word_q} + 1'b1;
          state_d = StateIdle;
        end
      end

      StateMask: begin
        if (mask_done_i) begin
          response_valid_o = 1'b1;
          response_rdata_o = mask_write_q ? '0 : mask_rdata_i;
          response_error_o = mask_error_i;
          mask_word_d = mask_word_q + 1'b1;
          state_d = StateIdle;
        end
      end

      StateCounter: begin
        counter_wait_d = counter_wait_q - 1'b1;
        if (counter_wait_q == '0) begin
          response_valid_o = 1'b1;
          response_rdata_o = counter_data_i;
          state_d = StateIdle;
        end
      end

      StateBeam: begin
        if (beam_done_i) begin
          response_valid_o = 1'b1;
          response_rdata_o = beam_prime_read_q ? beam_prime_start_i : 32'(beam_state_i);
          state_d = StateIdle;
        end
      end

      default: state_d = StateIdle;
    endcase
  end

  // Latch interrupt status until cleared
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_raw_i;

  // Update the register state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      shadow_q <= ConfigReset;
      frame_grains_q <= ResetFrameGrains;
      enable_q <= '0;
      beam_select_q <= '0;
      limits_q <= '{
          stall_grains: ResetStallGrains,
          quar_grains: ResetQuarGrains,
          err_limit: ResetErrLimit,
          log_span_max: ResetLogSpanMax,
          flush_timeout: ResetFlushTimeout,
          scrub_interval: ResetScrubInterval
      };
      ring_q <= '{retries: ResetRingRetries, default: '0};
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      plan_bank_q <= 1'b0;
      plan_index_q <= '0;
      plan_word_q <= '0;
      mask_word_q <= '0;
      counter_beam_q <= '0;
      counter_index_q <= '0;
      counter_wait_q <= '0;
      beam_prime_read_q <= 1'b0;
      plan_request_q <= 1'b0;
      plan_write_q <= 1'b0;
      plan_wdata_q <= '0;
      mask_request_q <= 1'b0;
      mask_write_q <= 1'b0;
      mask_wdata_q <= '0;
      counter_request_q <= 1'b0;
      beam_request_q <= 1'b0;
    end else begin
      state_q <= state_d;
      shadow_q <= shadow_d;
      frame_grains_q <= frame_grains_d;
      enable_q <= enable_d;
      beam_select_q <= beam_select_d;
      limits_q <= limits_d;
      ring_q <= ring_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
      plan_bank_q <= plan_bank_d;
      plan_index_q <= plan_index_d;
      plan_word_q <= plan_word_d;
      mask_word_q <= mask_word_d;
      counter_beam_q <= counter_beam_d;
      counter_index_q <= counter_index_d;
      counter_wait_q <= counter_wait_d;
      beam_prime_read_q <= beam_prime_read_d;
      plan_request_q <= plan_request_d;
      plan_write_q <= plan_write_d;
      mask_request_q <= mask_request_d;
      mask_write_q <= mask_write_d;
      counter_request_q <= counter_request_d;
      beam_request_q <= beam_request_d;
      if (plan_request_d) begin
        plan_wdata_q <= request_wdata_i;
      end
      if (mask_request_d) begin
        mask_wdata_q <= request_wdata_i;
      end
    end
  end

  // Drive the table and window requests
  assign plan_request_o = plan_request_q;
  assign plan_write_o = plan_write_q;
  assign plan_bank_o = plan_bank_q;
  assign plan_index_o = plan_index_q;
  assign plan_word_o = plan_word_q;
  assign plan_wdata_o = plan_wdata_q;
  assign mask_request_o = mask_request_q;
  assign mask_write_o = mask_write_q;
  assign mask_word_o = mask_word_q;
  assign mask_wdata_o = mask_wdata_q;
  assign counter_read_o = '{
          valid: counter_request_q,
          beam: counter_beam_q,
          index: counter_index_q
      };
  assign beam_request_o = beam_request_q;
  assign beam_select_o = beam_select_q;

  assign shadow_config_o = shadow_q;
  assign shadow_frame_grains_o = frame_grains_q;
  assign shadow_enable_o = enable_q;
  assign commit_request_o = commit_request;
  assign log_pop_o = log_pop;
  assign log_overflow_clear_o = log_overflow_clear;
  assign ring_config_o = ring_q;
  assign ring_clear_o = ring_clear;
  assign fault_limits_o = limits_q;
  assign irq_o = irq_q;

  // Window handshakes
  `NSP_ASSERT(RequestOnlyWhenIdle, request_valid_i |-> state_q == StateIdle)
  `NSP_ASSERT(PlanDoneOnlyWhenWaiting, plan_done_i |-> state_q == StatePlan)
  `NSP_ASSERT(MaskDoneOnlyWhenWaiting, mask_done_i |-> state_q == StateMask)
  `NSP_ASSERT(BeamDoneOnlyWhenWaiting, beam_done_i |-> state_q == StateBeam)
  `NSP_ASSERT(PlanWriteNeverBusy, plan_request_q && plan_write_q |-> !plan_busy_i[plan_bank_q])
  `NSP_ASSERT(CommitNeedsLegalMode, commit_request |-> mode_legal && !commit_pending_i)
  `NSP_ASSERT(IrqFollowsStatus, irq_o |-> |(irq_status_q & irq_enable_q))
  `NSP_ASSERT_KNOWN(ResponseValidKnown, response_valid_o)

endmodule
