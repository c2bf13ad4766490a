// Ingest frame boundaries

`include "nsp_assert.svh"

module nsp_ingest_frame
  import nsp_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [15:0] frame_grains_i,

    // Round starts, with the first grain and the grains of one span
    input  logic              start_i,
    input  logic [GrainW-1:0] grain_i,
    input  logic [       2:0] step_i,
    output logic              ready_o,

    // Frame boundary and grain count
    output logic              frame_tick_o,
    output logic [GrainW-1:0] grain_o
);

  localparam int unsigned FrameW = 16;
  localparam int unsigned BitW = $clog2(GrainW);

  typedef enum logic [1:0] {
    StIdle,
    StRemainder,
    StDecide,
    StReduce
  } state_e;

  state_e state_q;
  logic [FrameW-1:0] frames_q;
  logic expected_valid_q;
  logic [GrainW-1:0] expected_q;
  logic [GrainW-1:0] grain_q;
  logic [2:0] step_q;
  logic [FrameW:0] phase_q;
  logic [BitW-1:0] bit_q;
  logic [FrameW:0] shifted;
  logic continuous;
  logic wrapped;
  logic [GrainW-1:0] next_grain;

  assign ready_o = state_q == StIdle;
  assign continuous = expected_valid_q && (grain_i == expected_q) && (frame_grains_i == frames_q);
  assign shifted = {phase_q[FrameW-1:0], grain_q[GrainW-1]};
  assign {wrapped, next_grain} = {1'b0, grain_q} + (GrainW + 1)'(step_q);

  // Keep the grain modulo the frame length, by long division only after a discontinuity. The
  // wrap of the grain index is one, because 2^32 is no multiple of most frame lengths and the
  // frames start again at grain 0. The division rotates the grain through its top bit, so that it
  // is whole again at the decision and the port's grain keeps a flop of its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      frames_q <= '0;
      expected_valid_q <= 1'b0;
      expected_q <= '0;
      grain_q <= '0;
      step_q <= '0;
      phase_q <= '0;
      bit_q <= '0;
      frame_tick_o <= 1'b0;
      grain_o <= '0;
    end else begin
      frame_tick_o <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            grain_q  <= grain_i;
            step_q   <= step_i;
            grain_o  <= grain_i;
            frames_q <= frame_grains_i;
            if (continuous) begin
              state_q <= StDecide;
            end else begin
              phase_q <= '0;
              bit_q   <= BitW'(GrainW - 1);
              state_q <= StRemainder;
            end
          end
        end

        StRemainder: begin
          phase_q <= (shifted >= {1'b0, frames_q}) ? shifted - {1'b0, frames_q} : shifted;
          grain_q <= {grain_q[GrainW-2:0], grain_q[GrainW-1]};
          bit_q   <= bit_q - 1'b1;
          if (bit_q == '0) begin
            state_q <= StDecide;
          end
        end

        StDecide: begin
          frame_tick_o <= (frames_q != '0)
              && ((phase_q == '0) || (phase_q + (FrameW + 1)'(step_q) > {1'b0, frames_q}));
          phase_q <= phase_q + (FrameW + 1)'(step_q);
          expected_q <= next_grain;
          expected_valid_q <= frames_q != '0 && !wrapped;
          state_q <= StReduce;
        end

        StReduce: begin
          if (frames_q != '0 && phase_q >= {1'b0, frames_q}) begin
            phase_q <= phase_q - {1'b0, frames_q};
          end else begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  `NSP_ASSERT(StartOnlyWhenReady, start_i |-> ready_o)
  `NSP_ASSERT(WrapRestartsPhase, start_i && grain_i == '0 |=> state_q == StRemainder)
  `NSP_ASSERT(GrainWholeAtDecision, state_q == StDecide |-> grain_q == grain_o)
  `NSP_ASSERT(PhaseBelowFrame, state_q == StDecide && frames_q != '0 |-> phase_q < {1'b0, frames_q})
  `NSP_ASSERT(TickOnlyWithFrames, frame_tick_o |-> frames_q != '0)
  `NSP_ASSERT_KNOWN(TickKnown, frame_tick_o)

endmodule
