// Pipelined reciprocal

`include "nsp_assert.svh"

// The input is an unsigned integer x. The result is 1/x = mant * 2^-(OutW-1) * 2^-exp with mant in
// [2^(OutW-2), 2^(OutW-1)]. A zero input returns zero_o with mant all ones and exp zero.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_recip #(
    parameter  int unsigned InW  = 32,
    parameter  int unsigned OutW = 16,
    parameter  int unsigned TagW = 8,
    localparam int unsigned ExpW = (InW > 1) ? $clog2(InW) : 1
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

  localparam int unsigned Latency = 8;
  localparam int unsigned FracW = 15;
  localparam int unsigned ValueW = FracW + 1;
  localparam int unsigned IndexW = 8;
  localparam int unsigned TableSize = 1 << IndexW;
  localparam int unsigned ProductW = 2 * ValueW;
  localparam int unsigned NormW = (InW > ValueW) ? InW : ValueW;
  localparam int unsigned DropW = 2 * FracW - (OutW - 1);
  localparam logic [ProductW-1:0] TwoRounded = (1 << (2 * FracW + 1)) + (1 << (FracW - 1));

  // Check the output width against the internal precision
  if (OutW < 2 || OutW > ValueW) begin : gen_width_check
    $fatal(1, "OutW must lie between 2 and 16");
  end

  typedef logic [TableSize-1:0][ValueW-1:0] table_t;
  typedef longint unsigned wide_t;

  // Seed 1/f at the middle of each interval of f in [1, 2), in Q1.15
  function automatic table_t seed_table();
    table_t seeds;
    wide_t  numerator;
    numerator = wide_t'(1) << (FracW + IndexW + 2);
    for (int unsigned index = 0; index < TableSize; index++) begin
      seeds[index] = ValueW'((numerator / wide_t'(2 * TableSize + 2 * index + 1) + 1) >> 1);
    end
    return seeds;
  endfunction

  localparam table_t SeedTable = seed_table();

  logic [Latency:1] valid_q;
  logic [TagW-1:0] tag_q[1:Latency];
  logic zero_q[2:Latency];
  logic [ExpW-1:0] exp_q[3:Latency];
  logic [InW-1:0] x_q[1:2];
  logic [ExpW-1:0] shift_q;
  logic [ValueW-1:0] f_q[3:4];
  logic [ValueW-1:0] y0_q[4:6];
  logic [ProductW-1:0] product_q;
  logic [ValueW-1:0] correction_q;
  logic [OutW-1:0] mant_q;
  logic [ExpW-1:0] lz_count;
  logic lz_zero;

  // Field selects and rounding leave low and top bits of these unused
  /* verilator lint_off UNUSEDSIGNAL */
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
  assign correction = TwoRounded - product_q;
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

    // Stage 3: normalize to f in [1, 2)
    f_q[3] <= normalized[NormW-1-:ValueW];
    exp_q[3] <= ExpW'(InW - 1) - shift_q;

    // Stage 4: look up the seed y0
    f_q[4] <= f_q[3];
    y0_q[4] <= SeedTable[f_q[3][FracW-1-:IndexW]];

    // Stage 5: multiply f y0
    product_q <= f_q[4] * y0_q[4];
    y0_q[5] <= y0_q[4];

    // Stage 6: subtract from two and round to Q1.15
    correction_q <= correction[FracW+:ValueW];
    y0_q[6] <= y0_q[5];

    // Stage 7: refine y1 = y0 (2 - f y0)
    y1_q <= y0_q[6] * correction_q;

    // Stage 8: round to the output width
    mant_q <= zero_q[Latency-1] ? '1 : OutW'(mant_round);

    // Carry tag, zero flag and exponent
    for (int unsigned stage = 2; stage <= Latency; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
    for (int unsigned stage = 3; stage <= Latency; stage++) begin
      zero_q[stage] <= zero_q[stage-1];
    end
    for (int unsigned stage = 4; stage <= Latency; stage++) begin
      exp_q[stage] <= exp_q[stage-1];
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
