// Memory initialization sequencer

`include "nsp_assert.svh"

module nsp_ctrl_init #(
    parameter int unsigned NumSources = 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  init_o,
    input  logic [NumSources-1:0] done_i,
    output logic                  busy_o,
    output logic                  finished_o
);

  typedef enum logic [1:0] {
    StateStart,
    StatePulse,
    StateWait,
    StateDone
  } state_e;

  state_e state_q;
  logic [NumSources-1:0] seen_q;
  logic all_seen;

  // Collect done flags after the start pulse
  assign all_seen = &(seen_q | done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateStart;
      seen_q  <= '0;
    end else begin
      unique case (state_q)
        StateStart: state_q <= StatePulse;
        StatePulse: state_q <= StateWait;
        StateWait: begin
          seen_q <= seen_q | done_i;
          if (all_seen) begin
            state_q <= StateDone;
          end
        end
        StateDone: ;
        default: state_q <= StateStart;
      endcase
    end
  end

  assign init_o = state_q == StatePulse;
  assign busy_o = state_q != StateDone;
  assign finished_o = (state_q == StateWait) && all_seen;

  // Sequence checks
  `NSP_ASSERT(InitOnePulse, init_o |=> !init_o)
  `NSP_ASSERT(DoneStays, !busy_o |=> !busy_o)
  `NSP_ASSERT(FinishedOnce, finished_o |=> !busy_o && !finished_o)
  `NSP_ASSERT_KNOWN(BusyKnown, busy_o)

endmodule
