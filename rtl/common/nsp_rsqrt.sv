// Pipelined reciprocal square root

`include "nsp_assert.svh"

// The input is an unsigned integer x. The result is 1/sqrt(x) = mant * 2^-(OutW-1) * 2^-exp with
// mant in [2^(OutW-2), 2^(OutW-1)]. A zero input returns zero_o with mant all ones and exp zero.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_rsqrt #(
    parameter  int unsigned InW  = 32,
    parameter  int unsigned OutW = 16,
    parameter  int unsigned TagW = 8,
    localparam int unsigned ExpW = (InW > 2) ? $clog2(InW) - 1 : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            in_valid_i,
    input  logic [TagW-1:0] in_tag_i,
    input  logic [ InW-1:0] in_data_i,
    output logic            out_valid_o,
    output logic [TagW-1:0] out_tag_o,
    output logic [OutW-1:0] out_mant_o,
    output logic [ExpW-1:0] out_exp_o,
    output logic            out_zero_o
);

  localparam int unsigned Latency = 10;
  localparam int unsigned FracW = 15;
  localparam int unsigned ValueW = FracW + 1;
  localparam int unsigned IndexW = 7;
  localparam int unsigned TableSize = 1 << (IndexW + 1);
  localparam int unsigned ProductW = 2 * ValueW;
  localparam int unsigned NormW = (InW > ValueW) ? InW : ValueW;
  localparam int unsigned ShiftW = (InW > 1) ? $clog2(InW) : 1;
  localparam int unsigned DropW = 2 * FracW - (OutW - 1);
  localparam logic [ProductW-1:0] ThreeRounded = (3 << (2 * FracW)) + (1 << FracW);

  // Check the output width against the internal precision
  if (OutW < 2 || OutW > ValueW) begin : gen_width_check
    $fatal(1, "OutW must lie between 2 and 16");
  end

  typedef logic [TableSize-1:0][ValueW-1:0] table_t;
  typedef longint unsigned wide_t;

  // Return floor(sqrt(value))
  function automatic wide_t isqrt(wide_t value);
    wide_t root;
    wide_t trial;
    root = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      trial = root | (wide_t'(1) << bit_index);
      if (trial * trial <= value) begin
        root = trial;
      end
    end
    return root;
  endfunction

  // Seed 1/sqrt(g) at the middle of each interval of g in [1, 4), in Q1.15. The index is the
  // exponent parity (g = 2f when odd) above the top seven fraction bits of f.
  function automatic table_t seed_table();
    table_t seeds;
    wide_t scaled;
    wide_t denominator;
    int unsigned interval;
    for (int unsigned index = 0; index < TableSize; index++) begin
      interval = (1 << (IndexW + 1)) + 2 * (index % (1 << IndexW)) + 1;
      denominator = wide_t'(interval);
      if (index >= (1 << IndexW)) begin
        denominator = 2 * denominator;
      end
      scaled = (wide_t'(1) << (2 * FracW + IndexW + 3)) / denominator;
      seeds[index] = ValueW'((isqrt(scaled) + 1) >> 1);
    end
    return seeds;
  endfunction

  localparam table_t SeedTable = seed_table();

  logic [Latency:1] valid_q;
  logic [TagW-1:0] tag_q[1:Latency];
  logic zero_q[2:Latency];
  logic [ExpW-1:0] exp_q[3:Latency];
  logic odd_q[3:6];
  logic [InW-1:0] x_q[1:2];
  logic [ShiftW-1:0] shift_q;
  logic [ValueW-1:0] f_q[3:6];
  logic [ValueW-1:0] y0_q[4:8];
  logic [ValueW-1:0] scaled_square_q;
  logic [ProductW-1:0] product_q;
  logic [ValueW-1:0] correction_q;
  logic [OutW-1:0] mant_q;
  logic [ShiftW-1:0] lz_count;
  logic lz_zero;
  logic [ShiftW-1:0] msb_index;

  // Field selects and rounding leave low and top bits of these unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] square_q;
  logic [ProductW-1:0] y1_q;
  logic [NormW-1:0] normalized;
  logic [ProductW-1:0] correction;
  logic [ProductW-DropW:0] mant_round;
  /* verilator lint_on UNUSEDSIGNAL */

  nsp_lzc #(
      .Width(InW)
  ) u_lzc (
      .data_i (x_q[1]),
      .count_o(lz_count),
      .zero_o (lz_zero)
  );

  // Shift the leading one to the top of the normalized word
  always_comb begin
    normalized = '0;
    normalized[NormW-1-:InW] = x_q[2] << shift_q;
  end
  assign msb_index  = ShiftW'(InW - 1) - shift_q;
  assign correction = ThreeRounded - product_q;
  assign mant_round = (y1_q[ProductW-1:DropW-1] + 1'b1) >> 1;

  // Move valid flags along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    // Stage 1: register the input
    x_q[1] <= in_data_i;
    tag_q[1] <= in_tag_i;

    // Stage 2: count leading zeros
    x_q[2] <= x_q[1];
    shift_q <= lz_count;
    zero_q[2] <= lz_zero;

    // Stage 3: normalize to f in [1, 2) and halve the exponent
    f_q[3] <= normalized[NormW-1-:ValueW];
    odd_q[3] <= msb_index[0];
    exp_q[3] <= ExpW'(msb_index >> 1);

    // Stage 4: look up the seed y0
    f_q[4] <= f_q[3];
    odd_q[4] <= odd_q[3];
    y0_q[4] <= SeedTable[{odd_q[3], f_q[3][FracW-1-:IndexW]}];

    // Stage 5: square y0
    square_q <= y0_q[4] * y0_q[4];
    f_q[5] <= f_q[4];
    odd_q[5] <= odd_q[4];

    // Stage 6: take y0^2 in Q1.15, doubled when g = 2f
    scaled_square_q <= odd_q[5] ? square_q[2*FracW-1-:ValueW] : square_q[2*FracW-:ValueW];
    f_q[6] <= f_q[5];

    // Stage 7: multiply g y0^2
    product_q <= f_q[6] * scaled_square_q;

    // Stage 8: form (3 - g y0^2) / 2 in Q1.15
    correction_q <= correction[FracW+1+:ValueW];

    // Stage 9: refine y1 = y0 (3 - g y0^2) / 2
    y1_q <= y0_q[8] * correction_q;

    // Stage 10: round to the output width
    mant_q <= zero_q[Latency-1] ? '1 : OutW'(mant_round);

    // Carry tag, zero flag, exponent and seed
    for (int unsigned stage = 2; stage <= Latency; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
    for (int unsigned stage = 3; stage <= Latency; stage++) begin
      zero_q[stage] <= zero_q[stage-1];
    end
    for (int unsigned stage = 4; stage <= Latency; stage++) begin
      exp_q[stage] <= exp_q[stage-1];
    end
    for (int unsigned stage = 5; stage <= 8; stage++) begin
      y0_q[stage] <= y0_q[stage-1];
    end
  end

  assign out_valid_o = valid_q[Latency];
  assign out_tag_o   = tag_q[Latency];
  assign out_mant_o  = mant_q;
  assign out_exp_o   = zero_q[Latency] ? '0 : exp_q[Latency];
  assign out_zero_o  = zero_q[Latency];

  `NSP_ASSERT(FixedLatency, in_valid_i |-> ##Latency out_valid_o)
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
