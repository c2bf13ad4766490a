// Zero-DM means of a span

`include "nsp_assert.svh"

module nsp_rfi_zero_dm
  import nsp_pkg::*;
  import nsp_rfi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sums and counts of a finished span
    input  logic                           in_valid_i,
    output logic                           in_ready_o,
    input  logic [MaxSpan-1:0][  SumW-1:0] in_sum_i,
    input  logic [MaxSpan-1:0][CountW-1:0] in_count_i,

    // Rounded means, one per time sample
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output logic [MaxSpan-1:0][CleanW-1:0] out_mean_o
);

  localparam int unsigned RecipLatency = 8;
  localparam int unsigned MagnitudeW = SumW - 1;
  localparam int unsigned MantW = 16;
  localparam int unsigned ExpW = $clog2(CountW);
  localparam int unsigned EstimateW = MagnitudeW + MantW + 1;
  localparam int unsigned QuotientW = CleanW + 1;
  localparam int unsigned IndexW = $clog2(MaxSpan);

  typedef enum logic [1:0] {
    StateIdle,
    StateIssue,
    StateDrain,
    StateDone
  } state_e;

  // Fields that travel beside the reciprocal
  typedef struct packed {
    logic                  valid;
    logic [IndexW-1:0]     index;
    logic                  negative;
    logic                  empty;
    logic [MagnitudeW-1:0] magnitude;
    logic [CountW-1:0]     count;
  } carry_t;

  state_e state_q;
  logic [MaxSpan-1:0][SumW-1:0] sum_q;
  logic [MaxSpan-1:0][CountW-1:0] count_q;
  logic [IndexW:0] issue_q;
  logic [IndexW:0] written_q;
  carry_t issue;
  carry_t carry_q[RecipLatency+6];

  assign in_ready_o  = (state_q == StateIdle);
  assign out_valid_o = (state_q == StateDone);

  // Step through the time samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      sum_q   <= '0;
      count_q <= '0;
      issue_q <= '0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (in_valid_i) begin
            sum_q   <= in_sum_i;
            count_q <= in_count_i;
            issue_q <= '0;
            state_q <= StateIssue;
          end
        end
        StateIssue: begin
          issue_q <= issue_q + 1'b1;
          if (issue_q == (IndexW + 1)'(MaxSpan - 1)) begin
            state_q <= StateDrain;
          end
        end
        StateDrain: begin
          if (written_q == (IndexW + 1)'(MaxSpan)) begin
            state_q <= StateDone;
          end
        end
        StateDone: begin
          if (out_ready_i) begin
            state_q <= StateIdle;
          end
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  // Split each sum into sign and magnitude
  always_comb begin
    logic [SumW-1:0] sum;
    sum = sum_q[issue_q[IndexW-1:0]];
    issue.valid = (state_q == StateIssue);
    issue.index = issue_q[IndexW-1:0];
    issue.negative = sum[SumW-1];
    issue.magnitude = sum[SumW-1] ? MagnitudeW'(-sum) : MagnitudeW'(sum);
    issue.count = count_q[issue_q[IndexW-1:0]];
    issue.empty = (issue.count == '0);
  end

  // Take the reciprocal of the count
  logic [MantW-1:0] recip_mant;
  logic [ ExpW-1:0] recip_exp;

  nsp_recip #(
      .InW (CountW),
      .OutW(MantW),
      .TagW(1)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue.valid),
      .in_tag_i   (1'b0),
      .in_data_i  (issue.count),
      .out_valid_o(),
      .out_tag_o  (),
      .out_mant_o (recip_mant),
      .out_exp_o  (recip_exp),
      .out_zero_o ()
  );

  // Carry the operands along the reciprocal and the correction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q[0] <= '0;
    end else begin
      carry_q[0] <= issue;
    end
  end

  for (genvar stage = 1; stage < RecipLatency + 6; stage++) begin : gen_carry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        carry_q[stage] <= '0;
      end else begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end
  end

  // Estimate the quotient from the reciprocal in two half products
  localparam int unsigned HalfW = MagnitudeW / 2;
  logic [MagnitudeW-HalfW+MantW-1:0] high_q;
  logic [HalfW+MantW-1:0] low_q;
  logic [ExpW-1:0] exp_q[2];
  logic [QuotientW:0] estimate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= '0;
      low_q <= '0;
      exp_q[0] <= '0;
      exp_q[1] <= '0;
      estimate_q <= '0;
    end else begin
      high_q <= carry_q[RecipLatency-1].magnitude[MagnitudeW-1:HalfW] * recip_mant;
      low_q <= carry_q[RecipLatency-1].magnitude[HalfW-1:0] * recip_mant;
      exp_q[0] <= recip_exp;
      exp_q[1] <= exp_q[0];
      estimate_q <= (QuotientW + 1)'(((EstimateW'(high_q) << HalfW) + EstimateW'(low_q))
          >> (MantW - 1 + 32'(exp_q[0])));
    end
  end

  // Correct the estimate by one step with the exact remainder
  logic signed [MagnitudeW+1:0] remainder_q;
  logic [QuotientW:0] quotient_q;
  logic [QuotientW:0] rounded_q;
  logic signed [MagnitudeW+1:0] fixed_remainder;
  logic [QuotientW:0] fixed_quotient;

  always_comb begin
    fixed_quotient  = quotient_q;
    fixed_remainder = remainder_q;
    if (remainder_q < 0) begin
      fixed_quotient  = quotient_q - 1'b1;
      fixed_remainder = remainder_q + (MagnitudeW + 2)'(carry_q[RecipLatency+2].count);
    end else if (remainder_q >= (MagnitudeW + 2)'(carry_q[RecipLatency+2].count)) begin
      fixed_quotient  = quotient_q + 1'b1;
      fixed_remainder = remainder_q - (MagnitudeW + 2)'(carry_q[RecipLatency+2].count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_q <= '0;
      quotient_q  <= '0;
      rounded_q   <= '0;
    end else begin
      remainder_q <= (MagnitudeW + 2)'(carry_q[RecipLatency+1].magnitude)
          - (MagnitudeW + 2)'(estimate_q * carry_q[RecipLatency+1].count);
      quotient_q <= estimate_q;
      if (((fixed_remainder <<< 1) > (MagnitudeW + 2)'(carry_q[RecipLatency+2].count))
          || (((fixed_remainder <<< 1) == (MagnitudeW + 2)'(carry_q[RecipLatency+2].count))
              && fixed_quotient[0])) begin
        rounded_q <= fixed_quotient + 1'b1;
      end else begin
        rounded_q <= fixed_quotient;
      end
    end
  end

  // Apply the sign and store the mean

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_mean_o <= '0;
      written_q  <= '0;
    end else begin
      if (in_valid_i && in_ready_o) begin
        written_q <= '0;
      end else if (carry_q[RecipLatency+3].valid) begin
        written_q <= written_q + 1'b1;
        if (carry_q[RecipLatency+3].empty) begin
          out_mean_o[carry_q[RecipLatency+3].index] <= '0;
        end else if (carry_q[RecipLatency+3].negative) begin
          out_mean_o[carry_q[RecipLatency+3].index] <= CleanW'(-rounded_q);
        end else begin
          out_mean_o[carry_q[RecipLatency+3].index] <= CleanW'(rounded_q);
        end
      end
    end
  end

  // Check the pipeline
  `NSP_ASSERT(
      MeanFitsSample,
      carry_q[RecipLatency+3].valid && !carry_q[RecipLatency+3].empty |-> rounded_q <= (QuotientW + 1)'(128))
  `NSP_ASSERT(
      OneCorrectionEnough,
      carry_q[RecipLatency+2].valid && !carry_q[RecipLatency+2].empty |-> (fixed_remainder >= 0) && (fixed_remainder < (MagnitudeW + 2)'(carry_q[RecipLatency+2].count)))


  // Round a mean that lies half way between two values
  `NSP_COVER(CoverZeroDmTie, carry_q[RecipLatency+2].valid && !carry_q[RecipLatency+2].empty
             && (fixed_remainder <<< 1) == (MagnitudeW + 2)'(carry_q[RecipLatency+2].count))

endmodule
