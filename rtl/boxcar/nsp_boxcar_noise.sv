// Boxcar noise estimate update

`include "nsp_assert.svh"

module nsp_boxcar_noise
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Item count of the row at search stage 3
    input logic              count_valid_i,
    input logic [CountW-1:0] count_i,

    // Item sum and old estimate at stage 6
    input logic [  BoxW-1:0] item_sum_i,
    input logic [ MeanW-1:0] mean_i,
    input logic [LevelW-1:0] level_i,

    // Record fields of the same row as it reaches later stages
    input logic [AverageShiftW-1:0] mean_shift_i,
    input logic [        MeanW-1:0] mean_base_i,
    input logic [    VarianceW-1:0] clip_variance_i,
    input logic [    VarianceW-1:0] variance_i,
    input logic [AverageShiftW-1:0] variance_shift_i,
    input logic [    VarianceW-1:0] variance_base_i,

    // New mean at stage 10 and new variance at stage 21
    output logic [    MeanW-1:0] mean_o,
    output logic [VarianceW-1:0] variance_o
);

  localparam int unsigned RecipExpW = $clog2(CountW);

  logic signed [31:0] error_7_q;
  logic signed [31:0] mean_target_7_q;
  logic [27:0] error_magnitude_8_q;
  logic signed [33:0] mean_scaled_8_q;
  logic signed [33:0] mean_step_9_q;
  logic [MeanW-1:0] mean_10_q;
  logic [23:0] square_high_9_q;
  logic [31:0] square_mid_9_q;
  logic [31:0] square_low_9_q;
  logic [55:0] square_tail_10_q;
  logic [23:0] square_high_10_q;
  logic [55:0] square_11_q;
  logic [15:0] recip_mant;
  logic [RecipExpW-1:0] recip_exp;
  // A zero count never updates the estimate, so the zero flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic recip_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RecipExpW-1:0] recip_exp_q[12:15];
  logic [3:0][31:0] limb_12_q;
  logic [47:0] low_13_q;
  logic [47:0] high_13_q;
  logic [31:0] product_low_14_q;
  logic [24:0] product_middle_14_q;
  logic [23:0] product_top_14_q;
  logic [79:0] product_15_q;
  logic [65:0] nu_scaled_16_q;
  logic [VarianceW-1:0] nu_17_q;
  logic signed [33:0] variance_difference_18_q;
  logic [34:0] clip_bound_17_q;
  logic signed [33:0] clip_difference_18_q;
  logic clipped_18_q;
  logic signed [34:0] variance_scaled_19_q;
  logic signed [33:0] variance_step_20_q;
  logic [VarianceW-1:0] variance_21_q;

  nsp_recip #(
      .InW (CountW),
      .OutW(16),
      .TagW(1)
  ) u_count_recip (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(count_valid_i),
      .in_tag_i(1'b0),
      .in_data_i(count_i),
      .out_valid_o(),
      .out_tag_o(),
      .out_mant_o(recip_mant),
      .out_exp_o(recip_exp),
      .out_zero_o(recip_zero)
  );

  // The averages round as (x + 2^(k-1)) >>> k, formed as ((x >>> (k-1)) + 1) >>> 1 so that the
  // shift and the add sit in separate stages. With k = 0 the first step doubles x instead.
  function automatic logic signed [34:0] average_scale(logic signed [33:0] value,
                                                       logic [AverageShiftW-1:0] shift);
    if (shift == '0) begin
      return 35'(value) <<< 1;
    end
    return 35'(value) >>> (shift - AverageShiftW'(1));
  endfunction

  // Differences and rounding steps keep only the bits of their result
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    logic signed [31:0] mean;
    logic signed [34:0] mean_scaled;
    logic signed [34:0] mean_rounded;
    logic signed [34:0] variance_rounded;
    logic [33:0] nu_rounded;

    // Error and mean target of the item sum
    mean = 32'(signed'(mean_i));
    error_7_q <= (32'(signed'(item_sum_i)) <<< 8) - (mean <<< (3 - level_i));
    mean_target_7_q <= (32'(signed'(item_sum_i)) <<< (5 + level_i)) - mean;

    // Scale the mean step and take the error magnitude
    error_magnitude_8_q <= 28'(error_7_q[31] ? -error_7_q : error_7_q);
    mean_scaled = average_scale(34'(mean_target_7_q), mean_shift_i);
    mean_scaled_8_q <= mean_scaled[33:0];

    // Round the mean step and square the error in parts
    mean_rounded = (35'(mean_scaled_8_q) + 35'sd1) >>> 1;
    mean_step_9_q <= mean_rounded[33:0];
    square_high_9_q <= 24'(error_magnitude_8_q[27:16] * error_magnitude_8_q[27:16]);
    square_mid_9_q <= 32'(error_magnitude_8_q[27:16] * error_magnitude_8_q[15:0]);
    square_low_9_q <= error_magnitude_8_q[15:0] * error_magnitude_8_q[15:0];

    // Step the mean and add the square's low parts
    mean_10_q <= MeanW'(34'(signed'(mean_base_i)) + mean_step_9_q);
    square_tail_10_q <= (56'(square_mid_9_q) << 17) + 56'(square_low_9_q);
    square_high_10_q <= square_high_9_q;

    square_11_q <= (56'(square_high_10_q) << 32) + square_tail_10_q;

    // Multiply the square by 1/c in limbs
    recip_exp_q[12] <= recip_exp;
    for (int unsigned limb = 0; limb < 4; limb++) begin
      limb_12_q[limb] <= 32'((limb == 3) ? {8'd0, square_11_q[55:48]} : square_11_q[16*limb+:16]) *
          recip_mant;
    end

    low_13_q <= 48'(limb_12_q[0]) + (48'(limb_12_q[1]) << 16);
    high_13_q <= 48'(limb_12_q[2]) + (48'(limb_12_q[3]) << 16);

    // Join the limb sums over two stages, the middle bits first
    product_low_14_q <= low_13_q[31:0];
    product_middle_14_q <= 25'(high_13_q[23:0]) + 25'(low_13_q[47:32]);
    product_top_14_q <= high_13_q[47:24];

    product_15_q <= {
      product_top_14_q + 24'(product_middle_14_q[24]), product_middle_14_q[23:0], product_low_14_q
    };

    // Scale by 2^-(14+x), then round the last bit and saturate
    nu_scaled_16_q <= 66'(product_15_q >> (14 + 32'(recip_exp_q[15])));

    nu_rounded = 34'(nu_scaled_16_q[32:0]) + 34'd1;
    nu_17_q <= (nu_scaled_16_q[65:33] != '0 || &nu_scaled_16_q[32:0]) ? '1 : nu_rounded[32:1];

    // Form the clip bound 5 v
    clip_bound_17_q <= (35'(clip_variance_i) << 2) + 35'(clip_variance_i);

    // Move the variance toward nu over three stages
    variance_difference_18_q <= 34'(nu_17_q) - 34'(variance_i);

    // Clip nu at 5 v, so that an item holding a pulse raises v by at most 4 v 2^-k. On noise
    // alone the clip lowers v by about 5%.
    clipped_18_q <= 35'(nu_17_q) > clip_bound_17_q;
    clip_difference_18_q <= 34'(variance_i) << 2;

    variance_scaled_19_q <= average_scale(
        clipped_18_q ? clip_difference_18_q : variance_difference_18_q, variance_shift_i
    );

    variance_rounded = (variance_scaled_19_q + 35'sd1) >>> 1;
    variance_step_20_q <= variance_rounded[33:0];

    variance_21_q <= VarianceW'(34'(variance_base_i) + variance_step_20_q);

    for (int unsigned stage = 13; stage <= 15; stage++) begin
      recip_exp_q[stage] <= recip_exp_q[stage-1];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign mean_o = mean_10_q;
  assign variance_o = variance_21_q;

  `NSP_ASSERT_KNOWN(CountValidKnown, count_valid_i)

endmodule
