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
    output logic                  finished_o,

    // Copies for the unit's ports, and the busy flag of the next cycle
    output logic init_port_o,
    output logic busy_port_o,
    output logic busy_next_o
);

  typedef enum logic [1:0] {
    StateStart,
    StatePulse,
    StateWait,
    StateDone
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [NumSources-1:0] seen_q;
  logic [NumSources-1:0] seen_d;
  logic all_seen;
  logic init_port_inverse_q;
  logic busy_port_q;

  // Collect done flags after the start pulse
  assign all_seen = &(seen_q | done_i);

  always_comb begin
    state_d = state_q;
    seen_d  = seen_q;
    unique case (state_q)
      StateStart: state_d = StatePulse;
      StatePulse: state_d = StateWait;
      StateWait: begin
        seen_d = seen_q | done_i;
        if (all_seen) begin
          state_d = StateDone;
        end
      end
      StateDone: ;
      default: state_d = StateStart;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateStart;
      seen_q  <= '0;
    end else begin
      state_q <= state_d;
      seen_q  <= seen_d;
    end
  end

  assign init_o = state_q == StatePulse;
  assign busy_o = state_q != StateDone;
  assign finished_o = (state_q == StateWait) && all_seen;
  assign busy_next_o = state_d != StateDone;

  // Drive the ports from flops of their own, because the request and the busy flag fan out to
  // every RAM of the unit. The request copy is kept inverted so that synthesis does not merge it
  // with the state register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_port_inverse_q <= 1'b1;
      busy_port_q <= 1'b1;
    end else begin
      init_port_inverse_q <= state_d != StatePulse;
      busy_port_q <= busy_next_o;
    end
  end

  assign init_port_o = !init_port_inverse_q;
  assign busy_port_o = busy_port_q;

  // Sequence checks
  `NSP_ASSERT(InitOnePulse, init_o |=> !init_o)
  `NSP_ASSERT(DoneStays, !busy_o |=> !busy_o)
  `NSP_ASSERT(FinishedOnce, finished_o |=> !busy_o && !finished_o)
  `NSP_ASSERT(InitPortFollows, init_port_o == init_o)
  `NSP_ASSERT(BusyPortFollows, busy_port_o == busy_o)
  `NSP_ASSERT_KNOWN(BusyKnown, busy_o)

endmodule
