// Shadowed configuration registers

`include "nsp_assert.svh"

module nsp_ctrl_shadow_regs
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                write_i,
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic [ApbDataW-1:0] wdata_i,
    input  logic [ApbDataW-1:0] byte_mask_i,
    output logic [ApbDataW-1:0] image_o,
    output logic                mapped_o,

    // Shadow values
    output config_t                shadow_config_o,
    output logic    [        15:0] shadow_frame_grains_o,
    output logic    [MaxBeams-1:0] shadow_enable_o,
    output logic                   mode_legal_o
);

  localparam int unsigned BeamsLog2Max = $clog2(MaxBeams);
  localparam int unsigned ChannelsLog2Max = $clog2(MaxChannels);
  localparam int unsigned ChannelsLog2Min = $clog2(MinChannels);
  localparam int unsigned DelayLog2Max = $clog2(MaxDelay);
  localparam int unsigned DelayLog2Min = $clog2(MinDelay);
  localparam int unsigned BeamChannelsLog2Max = $clog2(MaxBeamChannels);
  localparam int unsigned BeamRowsLog2Max = $clog2(MaxBeamRows);

  config_t shadow_q;
  config_t shadow_d;
  logic [15:0] frame_grains_q;
  logic [15:0] frame_grains_d;
  logic [MaxBeams-1:0] enable_q;
  logic [MaxBeams-1:0] enable_d;
  logic [ApbDataW-1:0] image;
  logic [ApbDataW-1:0] merged;
  logic mode_legal;
  logic [$clog2(BeamEnableWords)-1:0] enable_word;

  assign enable_word = addr_i[2+:$clog2(BeamEnableWords)];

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
    if (32'(shadow_q.beams_log2) + 32'(shadow_q.delay_log2) > BeamRowsLog2Max) begin
      mode_legal = 1'b0;
    end
    if (shadow_q.span > Span32) mode_legal = 1'b0;
    if (frame_grains_q == '0) mode_legal = 1'b0;
  end

  // Read the shadow registers
  always_comb begin
    image = '0;
    mapped_o = 1'b1;
    unique case (addr_i)
      RegMode: begin
        image[ModeBeamsLsb+:4] = shadow_q.beams_log2;
        image[ModeChannelsLsb+:4] = shadow_q.channels_log2;
        image[ModeDelayLsb+:4] = shadow_q.delay_log2;
        image[ModeSpanLsb+:2] = shadow_q.span;
        image[ModePlanBankBit] = shadow_q.plan_bank;
      end
      RegFrameGrains: image[15:0] = frame_grains_q;
      RegFarShift: image[FarShiftW-1:0] = shadow_q.far_shift;
      RegRfiClip: image[15:0] = shadow_q.clip_threshold;
      RegRfiShift: begin
        image[7:0] = shadow_q.mean_shift;
        image[RfiSpreadShiftLsb+:8] = shadow_q.spread_shift;
        image[RfiSettleLsb+:SettleFieldW] = shadow_q.rfi_settle;
      end
      RegRfiSpread: begin
        image[15:0] = shadow_q.spread_low;
        image[HighHalfLsb+:16] = shadow_q.spread_high;
      end
      RegRfiMask: begin
        image[7:0] = shadow_q.excision_limit;
        image[RfiMaskHoldLsb+:8] = shadow_q.mask_hold;
      end
      RegCandThreshold: image[SnrW-1:0] = shadow_q.cand_threshold;
      RegTrigThreshold: image[SnrW-1:0] = shadow_q.trigger_threshold;
      RegMinCount: image[CountW-1:0] = shadow_q.min_count;
      RegLink: begin
        image[15:0] = shadow_q.link_sweep;
        image[HighHalfLsb+:16] = shadow_q.link_time;
      end
      RegLinkWidth: image[3:0] = shadow_q.link_width;
      RegNoiseVarSeed: image = shadow_q.noise_var_seed;
      RegNoiseMeanSeed: begin
        image[15:0] = shadow_q.noise_mean_seed;
        image[NoiseShiftLsb+:NoiseShiftW] = shadow_q.noise_shift;
        image[NoiseSettleLsb+:SettleFieldW] = shadow_q.noise_settle;
      end
      RegTrigHoldoff: image[15:0] = shadow_q.trigger_holdoff;
      RegDumpWindow: begin
        image[15:0] = shadow_q.dump_pre;
        image[HighHalfLsb+:16] = shadow_q.dump_post;
      end
      RegDataBaseLow: image[31:AddrLowZeroW] = shadow_q.data_base[31:AddrLowZeroW];
      RegDataBaseHigh: image[AddrHighW-1:0] = shadow_q.data_base[AxiAddrW-1:32];
      RegBeamStrideLow: image[31:AddrLowZeroW] = shadow_q.beam_stride[31:AddrLowZeroW];
      RegBeamStrideHigh: image[AddrHighW-1:0] = shadow_q.beam_stride[AxiAddrW-1:32];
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
            image[b] = enable_q[32*32'(enable_word)+b];
          end
        end
      end
      default: mapped_o = 1'b0;
    endcase
  end

  assign image_o = image;
  assign merged  = (image & ~byte_mask_i) | (wdata_i & byte_mask_i);

  // Write the shadow registers
  always_comb begin
    shadow_d = shadow_q;
    frame_grains_d = frame_grains_q;
    enable_d = enable_q;
    if (write_i) begin
      unique case (addr_i)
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
          shadow_d.rfi_settle   = merged[RfiSettleLsb+:SettleFieldW];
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
          shadow_d.noise_settle = merged[NoiseSettleLsb+:SettleFieldW];
        end
        RegTrigHoldoff: shadow_d.trigger_holdoff = merged[15:0];
        RegDumpWindow: begin
          shadow_d.dump_pre  = merged[15:0];
          shadow_d.dump_post = merged[HighHalfLsb+:16];
        end
        RegDataBaseLow: shadow_d.data_base[31:0] = {merged[31:AddrLowZeroW], AddrLowZeroW'(0)};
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
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= ConfigReset;
      frame_grains_q <= ResetFrameGrains;
      enable_q <= '0;
    end else begin
      shadow_q <= shadow_d;
      frame_grains_q <= frame_grains_d;
      enable_q <= enable_d;
    end
  end

  assign shadow_config_o = shadow_q;
  assign shadow_frame_grains_o = frame_grains_q;
  assign shadow_enable_o = enable_q;
  assign mode_legal_o = mode_legal;

  `NSP_ASSERT_KNOWN(ModeLegalKnown, mode_legal_o)

endmodule
