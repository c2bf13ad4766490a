// Boxcar S/N of one width

`include "nsp_assert.svh"

module nsp_boxcar_snr
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
#(
    parameter logic [15:0] Height = 16'd32768
) (
    input logic clk_i,
    input logic rst_ni,

    // Window numerator and the gain of its count
    input logic                         valid_i,
    input logic signed [NumeratorW-1:0] numerator_i,
    input gain_t                        gain_i,

    output logic [SnrW-1:0] code_o,
    output logic            zero_o
);

  localparam int unsigned Latency = 7;
  localparam int unsigned ProductW = 64;

  logic [31:0] positive;
  logic [31:0] numerator_1_q;
  logic [31:0] gain_1_q;
  logic [31:0] part_low_q;
  logic [31:0] part_high_q;
  logic [31:0] part_mid_a_q;
  logic [31:0] part_mid_b_q;
  logic [32:0] mid_q;
  logic [31:0] low_3_q;
  logic [31:0] high_3_q;
  logic [32:0] total_middle_4_q;
  logic [15:0] total_low_4_q;
  logic [15:0] total_high_4_q;
  logic [1:0] total_carry_4_q;
  logic [ProductW-1:0] total_q;
  logic [ProductW-1:0] shifted_q;
  logic [SnrW-1:0] code_q;
  logic [GainShiftW-1:0] shift_q[1:5];
  logic zero_q[1:Latency];
  logic [5:1] valid_q;

  // Rounding drops the lowest bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SnrW+1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  // Report negative numerators as zero
  assign positive = numerator_i[NumeratorW-1] ? '0 :
      (numerator_i[NumeratorW-2:32] != '0) ? '1 : numerator_i[31:0];
  assign rounded = (SnrW + 2)'(shifted_q[SnrW:0]) + (SnrW + 2)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    // Apply the width's height to the gain
    gain_1_q <= gain_i.mant * Height;
    numerator_1_q <= positive;
    shift_q[1] <= gain_i.shift;
    zero_q[1] <= gain_i.zero;

    // Form the partial products of numerator and gain
    part_low_q <= numerator_1_q[15:0] * gain_1_q[15:0];
    part_mid_a_q <= numerator_1_q[15:0] * gain_1_q[31:16];
    part_mid_b_q <= numerator_1_q[31:16] * gain_1_q[15:0];
    part_high_q <= numerator_1_q[31:16] * gain_1_q[31:16];

    // Add the middle products
    mid_q <= {1'b0, part_mid_a_q} + {1'b0, part_mid_b_q};
    low_3_q <= part_low_q;
    high_3_q <= part_high_q;

    // Add the middle product to the rows over two stages, the low 32 bits first
    total_middle_4_q <= {1'b0, high_3_q[15:0], low_3_q[31:16]} + {1'b0, mid_q[31:0]};
    total_low_4_q <= low_3_q[15:0];
    total_high_4_q <= high_3_q[31:16];
    total_carry_4_q <= {1'b0, mid_q[32]};

    total_q <= {
      total_high_4_q + 16'(total_carry_4_q) + 16'(total_middle_4_q[32]),
      total_middle_4_q[31:0],
      total_low_4_q
    };

    // Shift to one bit below the code
    shifted_q <= total_q >> (shift_q[5] - GainShiftW'(1));

    // Round and saturate
    code_q <= (shifted_q[ProductW-1:SnrW+1] != '0 || &shifted_q[SnrW:0]) ? '1 : rounded[SnrW:1];

    for (int unsigned stage = 2; stage <= 5; stage++) begin
      shift_q[stage] <= shift_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= Latency; stage++) begin
      zero_q[stage] <= zero_q[stage-1];
    end
  end

  assign code_o = code_q;
  assign zero_o = zero_q[Latency];

  `NSP_ASSERT(ShiftAboveOne, valid_q[5] |-> shift_q[5] >= GainShiftW'(1))

endmodule
