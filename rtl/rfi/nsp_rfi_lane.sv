// RFI channel pipeline

`include "nsp_assert.svh"

module nsp_rfi_lane
  import nsp_pkg::*;
  import nsp_rfi_pkg::*;
#(
    parameter int unsigned TagW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // One channel's grain
    input logic                                        in_valid_i,
    input logic           [        TagW-1:0]           in_tag_i,
    input logic           [GrainSamples-1:0][RawW-1:0] in_power_i,
    input logic           [GrainSamples-1:0]           in_present_i,
    input logic                                        in_host_mask_i,
    input channel_state_t                              in_state_i,
    input logic           [    ElapsedW-1:0]           in_elapsed_i,
    input config_t                                     config_i,

    // Cleaned grain and new state, a fixed latency later
    output logic                                          out_valid_o,
    output logic           [        TagW-1:0]             out_tag_o,
    output logic           [GrainSamples-1:0][CleanW-1:0] out_value_o,
    output logic           [GrainSamples-1:0]             out_weight_o,
    output channel_state_t                                out_state_o,
    output logic           [             3:0]             out_excised_o,
    output logic           [             3:0]             out_masked_o
);

  // Stage numbers of the pipeline
  localparam int unsigned RecipLatency = 8;
  localparam int unsigned StageRecip = 13;
  localparam int unsigned StageScale = StageRecip + RecipLatency + 1;
  localparam int unsigned Latency = StageScale + 12;

  localparam int unsigned SumXW = RawW + 3;
  localparam int unsigned DiffW = MeanW + 1;
  localparam int unsigned SumDevW = MeanW + 3;
  localparam int unsigned RecipHighW = ReciprocalW - RecipSplit;
  localparam int unsigned ScaledW = DiffW + 16;
  localparam int unsigned SigmaFracW = 14;

  // Fields carried through every stage
  typedef struct packed {
    logic                              valid;
    logic [TagW-1:0]                   tag;
    logic [GrainSamples-1:0][RawW-1:0] power;
    logic [GrainSamples-1:0]           present;
    logic                              host_mask;
    channel_state_t                    state;
    logic [3:0]                        mean_shift;
    logic [3:0]                        spread_shift;
  } carry_t;

  carry_t  carry_q  [Latency+1];

  // Only the cleaning settings of the registered configuration are read
  /* verilator lint_off UNUSEDSIGNAL */
  config_t config_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the configuration near its loads
  // The clip, shift and mask settings otherwise reach the late stages straight from the epoch
  // select. They change only between channel groups, after the pipeline has drained.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q <= '0;
    end else begin
      config_q <= config_i;
    end
  end

  // Ramp a shift over the settle span after the prime start, as floor(log2(elapsed + 1)) up to
  // the configured shift
  function automatic logic [3:0] ramped_shift(logic [7:0] shift, logic [ElapsedW-1:0] elapsed,
                                              logic [3:0] settle);
    logic [3:0] limit;
    logic [ElapsedW:0] count;
    logic [3:0] ramp;
    logic [3:0] span_log2;
    limit = (shift > 8'd15) ? 4'd15 : shift[3:0];
    span_log2 = (settle > 4'(SettleMax)) ? 4'(SettleMax) : settle;
    count = (ElapsedW + 1)'(elapsed) + (ElapsedW + 1)'(1);
    ramp = '0;
    for (int unsigned bit_index = 1; bit_index < 16; bit_index++) begin
      if (count[bit_index]) begin
        ramp = 4'(bit_index);
      end
    end
    if (settle == '0 || (ElapsedW + 1)'(elapsed) >= ((ElapsedW + 1)'(1) << span_log2)) begin
      return limit;
    end
    return (ramp < limit) ? ramp : limit;
  endfunction

  // Register the input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q[0] <= '0;
    end else begin
      carry_q[0].valid <= in_valid_i;
      carry_q[0].tag <= in_tag_i;
      carry_q[0].power <= in_power_i;
      carry_q[0].present <= in_present_i;
      carry_q[0].host_mask <= in_host_mask_i;
      carry_q[0].state <= in_state_i;
      carry_q[0].mean_shift <= ramped_shift(config_q.mean_shift, in_elapsed_i, config_q.rfi_settle);
      carry_q[0].spread_shift <= ramped_shift(
          config_q.spread_shift, in_elapsed_i, config_q.rfi_settle
      );
    end
  end

  for (genvar stage = 1; stage <= Latency; stage++) begin : gen_carry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        carry_q[stage] <= '0;
      end else begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end
  end

  // Count present samples and add them in pairs
  logic [3:0] present_count_q[1:Latency];
  logic [3:0][SumXW-2:0] pair_power_q;
  logic [SumXW-1:0] sum_power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_count_q[1] <= '0;
      pair_power_q <= '0;
    end else begin
      present_count_q[1] <= 4'($countones(carry_q[0].present));
      for (int unsigned pair = 0; pair < 4; pair++) begin
        pair_power_q[pair] <=
            (carry_q[0].present[2*pair] ? (SumXW - 1)'(carry_q[0].power[2*pair]) : '0)
            + (carry_q[0].present[2*pair+1] ? (SumXW - 1)'(carry_q[0].power[2*pair+1]) : '0);
      end
    end
  end

  for (genvar stage = 2; stage <= Latency; stage++) begin : gen_present_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        present_count_q[stage] <= '0;
      end else begin
        present_count_q[stage] <= present_count_q[stage-1];
      end
    end
  end

  // Finish the power sum and look up the reciprocal count
  logic [ReciprocalW-1:0] seed_reciprocal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_power_q <= '0;
      seed_reciprocal_q <= '0;
    end else begin
      sum_power_q <= SumXW'(pair_power_q[0]) + SumXW'(pair_power_q[1])
          + SumXW'(pair_power_q[2]) + SumXW'(pair_power_q[3]);
      seed_reciprocal_q <= reciprocal_count(present_count_q[1]);
    end
  end

  // Multiply the sum by the reciprocal count in two halves
  logic [SumXW+RecipHighW-1:0] seed_mean_high_q;
  logic [SumXW+RecipSplit-1:0] seed_mean_low_q;
  logic [MeanW-1:0] seed_mean_q[4:Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_mean_high_q <= '0;
      seed_mean_low_q  <= '0;
    end else begin
      seed_mean_high_q <= sum_power_q * seed_reciprocal_q[ReciprocalW-1:RecipSplit];
      seed_mean_low_q  <= sum_power_q * seed_reciprocal_q[RecipSplit-1:0];
    end
  end

  // Round the seed mean to Q16.8
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_mean_q[4] <= '0;
    end else begin
      seed_mean_q[4] <= MeanW'(((ProductW'(seed_mean_high_q) << RecipSplit)
          + ProductW'(seed_mean_low_q) + ProductW'(1 << 15)) >> 16);
    end
  end

  for (genvar stage = 5; stage <= Latency; stage++) begin : gen_seed_mean
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seed_mean_q[stage] <= '0;
      end else begin
        seed_mean_q[stage] <= seed_mean_q[stage-1];
      end
    end
  end

  // Pick the reference mean and form each sample's difference
  logic seeding_at_4;
  logic [MeanW-1:0] reference_mean;
  logic [GrainSamples-1:0][DiffW-1:0] difference_q[5:StageScale-1];

  assign seeding_at_4   = !carry_q[4].state.seeded;
  assign reference_mean = seeding_at_4 ? seed_mean_q[4] : carry_q[4].state.mean;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      difference_q[5] <= '0;
    end else begin
      for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
        difference_q[5][sample] <= {1'b0, carry_q[4].power[sample], 8'd0} - {1'b0, reference_mean};
      end
    end
  end

  for (genvar stage = 6; stage <= StageScale - 1; stage++) begin : gen_difference
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        difference_q[stage] <= '0;
      end else begin
        difference_q[stage] <= difference_q[stage-1];
      end
    end
  end

  // Take absolute deviations
  logic [GrainSamples-1:0][MeanW-1:0] deviation_q[6:StageScale+4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deviation_q[6] <= '0;
    end else begin
      for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
        deviation_q[6][sample] <= difference_q[5][sample][DiffW-1]
            ? MeanW'(-difference_q[5][sample]) : MeanW'(difference_q[5][sample]);
      end
    end
  end

  for (genvar stage = 7; stage <= StageScale + 4; stage++) begin : gen_deviation
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        deviation_q[stage] <= '0;
      end else begin
        deviation_q[stage] <= deviation_q[stage-1];
      end
    end
  end

  // Add the present deviations for the seed spread and look up the reciprocal count
  logic [3:0][SumDevW-2:0] pair_deviation_q;
  logic [SumDevW-1:0] sum_deviation_q;
  logic [ReciprocalW-1:0] spread_reciprocal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_deviation_q <= '0;
      sum_deviation_q <= '0;
      spread_reciprocal_q <= '0;
    end else begin
      spread_reciprocal_q <= reciprocal_count(present_count_q[7]);
      for (int unsigned pair = 0; pair < 4; pair++) begin
        pair_deviation_q[pair] <=
            (carry_q[6].present[2*pair] ? (SumDevW - 1)'(deviation_q[6][2*pair]) : '0)
            + (carry_q[6].present[2*pair+1] ? (SumDevW - 1)'(deviation_q[6][2*pair+1]) : '0);
      end
      sum_deviation_q <= SumDevW'(pair_deviation_q[0]) + SumDevW'(pair_deviation_q[1])
          + SumDevW'(pair_deviation_q[2]) + SumDevW'(pair_deviation_q[3]);
    end
  end

  // Scale the seed spread by the reciprocal count
  logic [SumDevW+RecipHighW-1:0] seed_spread_high_q;
  logic [SumDevW+RecipSplit-1:0] seed_spread_low_q;
  logic [MeanW-1:0] seed_spread_q[10:Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_spread_high_q <= '0;
      seed_spread_low_q  <= '0;
      seed_spread_q[10]  <= '0;
    end else begin
      seed_spread_high_q <= sum_deviation_q * spread_reciprocal_q[ReciprocalW-1:RecipSplit];
      seed_spread_low_q <= sum_deviation_q * spread_reciprocal_q[RecipSplit-1:0];
      seed_spread_q[10] <= MeanW'(((ProductW'(seed_spread_high_q) << RecipSplit)
          + ProductW'(seed_spread_low_q) + ProductW'(1 << 23)) >> 24);
    end
  end

  for (genvar stage = 11; stage <= Latency; stage++) begin : gen_seed_spread
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seed_spread_q[stage] <= '0;
      end else begin
        seed_spread_q[stage] <= seed_spread_q[stage-1];
      end
    end
  end

  // Form sigma from the spread in two halves
  logic [MeanW-1:0] spread_at_10;
  logic [MeanW/2+SigmaFactorW-1:0] sigma_high_q;
  logic [MeanW/2+SigmaFactorW-1:0] sigma_low_q;
  logic [MeanW-1:0] sigma_q;
  logic [MeanW+SigmaFactorW:0] sigma_sum;

  assign spread_at_10 = carry_q[10].state.seeded ? carry_q[10].state.spread : seed_spread_q[10];
  assign sigma_sum = ((MeanW + SigmaFactorW + 1)'(sigma_high_q) << (MeanW / 2))
      + (MeanW + SigmaFactorW + 1)'(sigma_low_q) + (MeanW + SigmaFactorW + 1)'(1 << (SigmaFracW - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sigma_high_q <= '0;
      sigma_low_q <= '0;
      sigma_q <= '0;
    end else begin
      sigma_high_q <= spread_at_10[MeanW-1:MeanW/2] * SigmaFactor;
      sigma_low_q  <= spread_at_10[MeanW/2-1:0] * SigmaFactor;
      if ((sigma_sum >> SigmaFracW) == '0) begin
        sigma_q <= MeanW'(1);
      end else if ((sigma_sum >> SigmaFracW) > (MeanW + SigmaFactorW + 1)'(SigmaLimit)) begin
        sigma_q <= SigmaLimit;
      end else begin
        sigma_q <= MeanW'(sigma_sum >> SigmaFracW);
      end
    end
  end

  // Take the reciprocal of sigma
  logic recip_valid;
  logic [15:0] recip_mant;
  logic [$clog2(MeanW)-1:0] recip_exp;

  nsp_recip #(
      .InW (MeanW),
      .OutW(16),
      .TagW(1)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (carry_q[StageRecip-1].valid),
      .in_tag_i   (1'b0),
      .in_data_i  (sigma_q),
      .out_valid_o(recip_valid),
      .out_tag_o  (),
      .out_mant_o (recip_mant),
      .out_exp_o  (recip_exp),
      .out_zero_o ()
  );

  // Copy the mantissa for every pair of samples
  // Each copy drives the multiplies of two samples, not one buffer tree that reaches all sixteen.
  // The copies differ in polarity and reset value, so that synthesis does not merge them.
  localparam int unsigned Pairs = GrainSamples / 2;
  logic [Pairs-1:0][15:0] mant_copy_q;
  logic [Pairs-1:0][15:0] mant_q;
  logic [$clog2(MeanW)-1:0] mant_exp_q;

  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_mant
    localparam bit Inverted = (pair % 2) == 1;
    localparam bit ResetHigh = ((pair / 2) % 2) == 1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mant_copy_q[pair] <= ResetHigh ? '1 : '0;
      end else begin
        mant_copy_q[pair] <= Inverted ? ~recip_mant : recip_mant;
      end
    end

    assign mant_q[pair] = Inverted ? ~mant_copy_q[pair] : mant_copy_q[pair];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mant_exp_q <= '0;
    end else begin
      mant_exp_q <= recip_exp;
    end
  end

  // Multiply each difference by the mantissa in two halves
  logic [GrainSamples-1:0][ScaledW-1:0] scaled_high_q;
  logic [GrainSamples-1:0][ScaledW-1:0] scaled_low_q;
  logic [$clog2(MeanW)-1:0] exp_q[StageScale+1:StageScale+3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_high_q <= '0;
      scaled_low_q <= '0;
      exp_q[StageScale+1] <= '0;
    end else begin
      for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
        scaled_high_q[sample] <= ScaledW'($signed(
            difference_q[StageScale-1][sample][DiffW-1:12]
        ) * $signed(
            {1'b0, mant_q[sample/2]}
        ));
        scaled_low_q[sample] <= ScaledW'(difference_q[StageScale-1][sample][11:0]
            * mant_q[sample/2]);
      end
      exp_q[StageScale+1] <= mant_exp_q;
    end
  end

  // Add the halves and the rounding constant
  logic [GrainSamples-1:0][ScaledW-1:0] rounded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounded_q <= '0;
      exp_q[StageScale+2] <= '0;
      exp_q[StageScale+3] <= '0;
    end else begin
      for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
        rounded_q[sample] <= (scaled_high_q[sample] << 12) + scaled_low_q[sample]
            + (ScaledW'(1) << (10 + exp_q[StageScale+1]));
      end
      exp_q[StageScale+2] <= exp_q[StageScale+1];
      exp_q[StageScale+3] <= exp_q[StageScale+2];
    end
  end

  // Shift to cleaned LSB and take magnitudes
  logic [GrainSamples-1:0][ScaledW-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else begin
      for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
        value_q[sample] <= ScaledW'($signed(rounded_q[sample]) >>> (11 + exp_q[StageScale+2]));
      end
    end
  end

  // Decide each sample's outcome
  localparam int unsigned StageOutcome = StageScale + 3;
  logic channel_masked;
  logic [GrainSamples-1:0] excised_q;
  logic [GrainSamples-1:0] used_q;
  logic [GrainSamples-1:0] passed_q;
  logic [GrainSamples-1:0][CleanW-1:0] clean_q;
  logic [3:0] excised_count_q;
  logic [3:0] masked_count_q;

  assign channel_masked = carry_q[StageOutcome-1].host_mask || (carry_q[StageOutcome-1].state.hold != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excised_q <= '0;
      used_q <= '0;
      passed_q <= '0;
      clean_q <= '0;
      excised_count_q <= '0;
      masked_count_q <= '0;
    end else begin
      logic [GrainSamples-1:0] excised;
      logic [GrainSamples-1:0] passed;
      for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
        logic [ScaledW-1:0] magnitude;
        magnitude = value_q[sample][ScaledW-1] ? -value_q[sample] : value_q[sample];
        excised[sample] = carry_q[StageOutcome-1].present[sample]
            && (magnitude > ScaledW'(config_q.clip_threshold));
        passed[sample] = carry_q[StageOutcome-1].present[sample] && !excised[sample] && !channel_masked;
        if (!passed[sample]) begin
          clean_q[sample] <= '0;
        end else if ($signed(value_q[sample]) > $signed(ScaledW'(127))) begin
          clean_q[sample] <= 8'sd127;
        end else if ($signed(value_q[sample]) < $signed(-ScaledW'(128))) begin
          clean_q[sample] <= -8'sd128;
        end else begin
          clean_q[sample] <= CleanW'(value_q[sample]);
        end
      end
      excised_q <= excised;
      passed_q <= passed;
      used_q <= carry_q[StageOutcome-1].present & ~excised;
      excised_count_q <= channel_masked ? 4'd0 : 4'($countones(excised));
      masked_count_q <= channel_masked ? 4'($countones(carry_q[StageOutcome-1].present)) : 4'd0;
    end
  end

  // Add the used samples for the update and look up the reciprocal count
  localparam int unsigned StageUsed = StageOutcome + 1;
  logic [3:0][SumXW-2:0] pair_used_power_q;
  logic [3:0][SumDevW-2:0] pair_used_deviation_q;
  logic [3:0] used_count_q;
  logic [SumXW-1:0] used_power_q;
  logic [SumDevW-1:0] used_deviation_q;
  logic [3:0] used_count_2_q;
  logic [ReciprocalW-1:0] used_reciprocal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_used_power_q <= '0;
      pair_used_deviation_q <= '0;
      used_count_q <= '0;
      used_power_q <= '0;
      used_deviation_q <= '0;
      used_count_2_q <= '0;
      used_reciprocal_q <= '0;
    end else begin
      for (int unsigned pair = 0; pair < 4; pair++) begin
        pair_used_power_q[pair] <=
            (used_q[2*pair] ? (SumXW - 1)'(carry_q[StageUsed-1].power[2*pair]) : '0)
            + (used_q[2*pair+1] ? (SumXW - 1)'(carry_q[StageUsed-1].power[2*pair+1]) : '0);
        pair_used_deviation_q[pair] <=
            (used_q[2*pair] ? (SumDevW - 1)'(deviation_q[StageUsed-1][2*pair]) : '0)
            + (used_q[2*pair+1] ? (SumDevW - 1)'(deviation_q[StageUsed-1][2*pair+1]) : '0);
      end
      used_count_q <= 4'($countones(used_q));
      used_power_q <= SumXW'(pair_used_power_q[0]) + SumXW'(pair_used_power_q[1])
          + SumXW'(pair_used_power_q[2]) + SumXW'(pair_used_power_q[3]);
      used_deviation_q <= SumDevW'(pair_used_deviation_q[0]) + SumDevW'(pair_used_deviation_q[1])
          + SumDevW'(pair_used_deviation_q[2]) + SumDevW'(pair_used_deviation_q[3]);
      used_count_2_q <= used_count_q;
      used_reciprocal_q <= reciprocal_count(used_count_q);
    end
  end

  // Scale the update sums by the reciprocal used count
  logic [SumXW+RecipHighW-1:0] update_mean_high_q;
  logic [SumXW+RecipSplit-1:0] update_mean_low_q;
  logic [SumDevW+RecipHighW-1:0] update_spread_high_q;
  logic [SumDevW+RecipSplit-1:0] update_spread_low_q;
  logic [MeanW-1:0] update_mean_q;
  logic [MeanW-1:0] update_spread_q;
  logic [3:0] used_count_3_q;
  logic [3:0] used_count_4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_mean_high_q <= '0;
      update_mean_low_q <= '0;
      update_spread_high_q <= '0;
      update_spread_low_q <= '0;
      update_mean_q <= '0;
      update_spread_q <= '0;
      used_count_3_q <= '0;
      used_count_4_q <= '0;
    end else begin
      update_mean_high_q <= used_power_q * used_reciprocal_q[ReciprocalW-1:RecipSplit];
      update_mean_low_q <= used_power_q * used_reciprocal_q[RecipSplit-1:0];
      update_spread_high_q <= used_deviation_q * used_reciprocal_q[ReciprocalW-1:RecipSplit];
      update_spread_low_q <= used_deviation_q * used_reciprocal_q[RecipSplit-1:0];
      update_mean_q <= MeanW'(((ProductW'(update_mean_high_q) << RecipSplit)
          + ProductW'(update_mean_low_q) + ProductW'(1 << 15)) >> 16);
      update_spread_q <= MeanW'(((ProductW'(update_spread_high_q) << RecipSplit)
          + ProductW'(update_spread_low_q) + ProductW'(1 << 23)) >> 24);
      used_count_3_q <= used_count_2_q;
      used_count_4_q <= used_count_3_q;
    end
  end

  // Move the running estimates toward the grain's estimates
  localparam int unsigned StageStep = StageUsed + 4;
  logic [3:0] mean_shift;
  logic [3:0] spread_shift;
  logic signed [DiffW:0] mean_step_q;
  logic signed [DiffW:0] spread_step_q;
  logic [3:0] used_count_5_q;

  assign mean_shift   = carry_q[StageStep-1].mean_shift;
  assign spread_shift = carry_q[StageStep-1].spread_shift;

  function automatic logic signed [DiffW:0] shift_round(logic signed [DiffW:0] value,
                                                        logic [3:0] shift);
    logic signed [DiffW:0] rounding;
    rounding = (shift == 4'd0) ? '0 : (DiffW + 1)'(1) <<< (shift - 4'd1);
    return (value + rounding) >>> shift;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_step_q <= '0;
      spread_step_q <= '0;
      used_count_5_q <= '0;
    end else begin
      mean_step_q <= shift_round(
          (DiffW + 1)'(update_mean_q) - (DiffW + 1)'(carry_q[StageStep-1].state.mean), mean_shift
      );
      spread_step_q <= shift_round(
          (DiffW + 1)'(update_spread_q) - (DiffW + 1)'(carry_q[StageStep-1].state.spread),
          spread_shift
      );
      used_count_5_q <= used_count_4_q;
    end
  end

  // Settle the new state word
  localparam int unsigned StageState = StageStep + 1;
  logic seeding;
  logic [MeanW-1:0] new_mean;
  logic [MeanW-1:0] new_spread;
  logic new_seeded;
  logic trip;
  logic [3:0] excised_total_q[StageOutcome+1:Latency];
  logic [3:0] excised_count_d_q[StageOutcome+1:Latency];
  logic [3:0] masked_count_d_q[StageOutcome+1:Latency];
  logic [GrainSamples-1:0][CleanW-1:0] clean_d_q[StageOutcome+1:Latency];
  logic [GrainSamples-1:0] passed_d_q[StageOutcome+1:Latency];

  assign seeding = !carry_q[StageState-1].state.seeded;

  always_comb begin
    if (seeding) begin
      new_seeded = present_count_q[StageState-1] != '0;
      new_mean   = new_seeded ? seed_mean_q[StageState-1] : '0;
      new_spread = new_seeded ? seed_spread_q[StageState-1] : '0;
    end else begin
      new_seeded = 1'b1;
      if (used_count_5_q == '0) begin
        new_mean   = carry_q[StageState-1].state.mean;
        new_spread = carry_q[StageState-1].state.spread;
      end else begin
        new_mean   = MeanW'((DiffW + 1)'(carry_q[StageState-1].state.mean) + mean_step_q);
        new_spread = MeanW'((DiffW + 1)'(carry_q[StageState-1].state.spread) + spread_step_q);
      end
    end
    trip = (excised_total_q[StageState-1] > config_q.excision_limit[3:0])
        && (config_q.excision_limit < 8'd8);
    if (new_seeded && (((new_spread >> 8) < MeanW'(config_q.spread_low))
                       || ((new_spread >> 8) > MeanW'(config_q.spread_high)))) begin
      trip = 1'b1;
    end
  end

  // Delay the outcomes to the state stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excised_total_q[StageOutcome+1] <= '0;
      excised_count_d_q[StageOutcome+1] <= '0;
      masked_count_d_q[StageOutcome+1] <= '0;
      clean_d_q[StageOutcome+1] <= '0;
      passed_d_q[StageOutcome+1] <= '0;
    end else begin
      excised_total_q[StageOutcome+1] <= 4'($countones(excised_q));
      excised_count_d_q[StageOutcome+1] <= excised_count_q;
      masked_count_d_q[StageOutcome+1] <= masked_count_q;
      clean_d_q[StageOutcome+1] <= clean_q;
      passed_d_q[StageOutcome+1] <= passed_q;
    end
  end

  for (genvar stage = StageOutcome + 2; stage <= Latency; stage++) begin : gen_outcome
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        excised_total_q[stage] <= '0;
        excised_count_d_q[stage] <= '0;
        masked_count_d_q[stage] <= '0;
        clean_d_q[stage] <= '0;
        passed_d_q[stage] <= '0;
      end else begin
        excised_total_q[stage] <= excised_total_q[stage-1];
        excised_count_d_q[stage] <= excised_count_d_q[stage-1];
        masked_count_d_q[stage] <= masked_count_d_q[stage-1];
        clean_d_q[stage] <= clean_d_q[stage-1];
        passed_d_q[stage] <= passed_d_q[stage-1];
      end
    end
  end

  // Register the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_tag_o <= '0;
      out_value_o <= '0;
      out_weight_o <= '0;
      out_state_o <= '0;
      out_excised_o <= '0;
      out_masked_o <= '0;
    end else begin
      out_valid_o <= carry_q[StageState-1].valid;
      out_tag_o <= carry_q[StageState-1].tag;
      out_value_o <= clean_d_q[StageState-1];
      out_weight_o <= passed_d_q[StageState-1];
      out_state_o.mean <= new_mean;
      out_state_o.spread <= new_spread;
      out_state_o.seeded <= new_seeded;
      out_state_o.hold <= trip ? config_q.mask_hold
                               : ((carry_q[StageState-1].state.hold != '0) ? carry_q[StageState-1].state.hold - 1'b1
                                                                 : '0);
      out_state_o.zero <= '0;
      out_excised_o <= excised_count_d_q[StageState-1];
      out_masked_o <= masked_count_d_q[StageState-1];
    end
  end

  // Check the pipeline against the reciprocal unit
  `NSP_ASSERT(RecipAligned, recip_valid == carry_q[StageScale-2].valid)
  `NSP_ASSERT(StateStageInRange, StageState <= Latency)


  // Seed grains, sample outcomes and mask trips
  `NSP_COVER(CoverSeedEmpty,
             carry_q[StageState-1].valid && seeding && present_count_q[StageState-1] == 4'd0)
  `NSP_COVER(CoverSeedFull,
             carry_q[StageState-1].valid && seeding && present_count_q[StageState-1] == 4'd8)
  `NSP_COVER(CoverSamplePassed, carry_q[StageOutcome].valid && passed_q != '0)
  `NSP_COVER(CoverSampleExcised, carry_q[StageOutcome].valid && excised_q != '0)
  `NSP_COVER(CoverSampleMasked, carry_q[StageOutcome].valid && masked_count_q != '0)
  `NSP_COVER(CoverSampleAbsent, carry_q[StageOutcome].valid && carry_q[StageOutcome].present != '1)
  `NSP_COVER(CoverTripSpreadLow, carry_q[StageState-1].valid && new_seeded
             && (new_spread >> 8) < MeanW'(config_q.spread_low))
  `NSP_COVER(CoverTripSpreadHigh, carry_q[StageState-1].valid && new_seeded
             && (new_spread >> 8) > MeanW'(config_q.spread_high))
  `NSP_COVER(CoverTripExcisions, carry_q[StageState-1].valid
             && excised_total_q[StageState-1] > config_q.excision_limit[3:0]
             && config_q.excision_limit < 8'd8)

endmodule
