// Boxcar S/N of one width

`include "nsp_assert.svh"

module nsp_boxcar_snr
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
#(
    parameter logic [15:0] Height = 16'd32768,
    localparam int unsigned CountExpW = $clog2(WindowCountW) - 1,
    localparam int unsigned VarianceExpW = $clog2(VarianceW) - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Window numerator and count
    input logic                           valid_i,
    input logic signed [  NumeratorW-1:0] numerator_i,
    input logic        [WindowCountW-1:0] count_i,

    // 1/sqrt(v) arriving with the count's root
    input logic [            15:0] variance_mant_i,
    input logic [VarianceExpW-1:0] variance_exp_i,
    input logic                    variance_zero_i,

    output logic [SnrW-1:0] code_o,
    output logic            zero_o
);

  localparam int unsigned RootLatency = 10;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned ProductW = 64;

  logic [15:0] count_mant;
  logic [CountExpW-1:0] count_exp;
  logic count_zero;
  logic [31:0] numerator_q[1:RootLatency];
  logic [31:0] positive;
  logic [31:0] numerator_11_q;
  logic [31:0] numerator_12_q;
  logic [31:0] numerator_13_q;
  logic [31:0] gain1_q;
  logic [15:0] gain1_round_q;
  logic [31:0] gain2_q;
  logic [31:0] part_low_q;
  logic [31:0] part_high_q;
  logic [31:0] part_mid_a_q;
  logic [31:0] part_mid_b_q;
  logic [32:0] mid_q;
  logic [31:0] low_15_q;
  logic [31:0] high_15_q;
  logic [32:0] total_middle_16_q;
  logic [15:0] total_low_16_q;
  logic [15:0] total_high_16_q;
  logic [1:0] total_carry_16_q;
  logic [ProductW-1:0] total_q;
  logic [ProductW-1:0] shifted_q;
  logic [SnrW-1:0] code_q;
  logic [ShiftW-1:0] shift_q[11:18];
  logic zero_q[11:19];

  // Round of the first gain leaves its low bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] gain1_rounded;
  logic [SnrW+1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  nsp_rsqrt #(
      .InW (WindowCountW),
      .OutW(16),
      .TagW(1)
  ) u_root (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(valid_i),
      .in_tag_i(1'b0),
      .in_data_i(count_i),
      .out_valid_o(),
      .out_tag_o(),
      .out_mant_o(count_mant),
      .out_exp_o(count_exp),
      .out_zero_o(count_zero)
  );

  // Report negative numerators as zero
  assign positive = numerator_i[NumeratorW-1] ? '0 :
      (numerator_i[NumeratorW-2:32] != '0) ? '1 : numerator_i[31:0];
  assign gain1_rounded = gain1_q + 32'h4000;
  assign rounded = (SnrW + 2)'(shifted_q[SnrW:0]) + (SnrW + 2)'(1);

  always_ff @(posedge clk_i) begin
    // Wait for the roots
    numerator_q[1] <= positive;
    for (int unsigned stage = 2; stage <= RootLatency; stage++) begin
      numerator_q[stage] <= numerator_q[stage-1];
    end

    // Multiply the two roots
    gain1_q <= variance_mant_i * count_mant;
    numerator_11_q <= numerator_q[RootLatency];
    shift_q[11] <= ShiftW'(20) + ShiftW'(variance_exp_i) + ShiftW'(count_exp);
    zero_q[11] <= variance_zero_i || count_zero;

    // Round the product to 16 bits
    gain1_round_q <= gain1_rounded[30:15];
    numerator_12_q <= numerator_11_q;

    // Apply the width's height
    gain2_q <= gain1_round_q * Height;
    numerator_13_q <= numerator_12_q;

    // Form the partial products of numerator and gain
    part_low_q <= numerator_13_q[15:0] * gain2_q[15:0];
    part_mid_a_q <= numerator_13_q[15:0] * gain2_q[31:16];
    part_mid_b_q <= numerator_13_q[31:16] * gain2_q[15:0];
    part_high_q <= numerator_13_q[31:16] * gain2_q[31:16];

    // Add the middle products
    mid_q <= {1'b0, part_mid_a_q} + {1'b0, part_mid_b_q};
    low_15_q <= part_low_q;
    high_15_q <= part_high_q;

    // Add the middle product to the rows over two stages, the low 32 bits first
    total_middle_16_q <= {1'b0, high_15_q[15:0], low_15_q[31:16]} + {1'b0, mid_q[31:0]};
    total_low_16_q <= low_15_q[15:0];
    total_high_16_q <= high_15_q[31:16];
    total_carry_16_q <= {1'b0, mid_q[32]};

    total_q <= {
      total_high_16_q + 16'(total_carry_16_q) + 16'(total_middle_16_q[32]),
      total_middle_16_q[31:0],
      total_low_16_q
    };

    // Shift to one bit below the code
    shifted_q <= total_q >> (shift_q[17] - ShiftW'(1));

    // Round and saturate
    code_q <= (shifted_q[ProductW-1:SnrW+1] != '0 || &shifted_q[SnrW:0]) ? '1 : rounded[SnrW:1];

    for (int unsigned stage = 12; stage <= 18; stage++) begin
      shift_q[stage] <= shift_q[stage-1];
    end
    for (int unsigned stage = 12; stage <= 19; stage++) begin
      zero_q[stage] <= zero_q[stage-1];
    end
  end

  assign code_o = code_q;
  assign zero_o = zero_q[19];

  `NSP_ASSERT(ShiftAboveOne, shift_q[17] >= ShiftW'(1))

endmodule
