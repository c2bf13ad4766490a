// Retired grain of the error log

`include "nsp_assert.svh"

module nsp_ctrl_retire
  import nsp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Items leaving nsp_cluster, with the grain of the latest one a cycle after its pulse
    input epoch_pulse_t              retire_i,
    input logic         [GrainW-1:0] item_grain_i,
    input span_e                     span_i      [NumEpochs],

    // Items in flight, the oldest item that ingest holds, and the first grain of ingest's latest
    // round
    input logic         [NumEpochs-1:0] epoch_busy_i,
    input epoch_pulse_t                 pending_i,
    input logic         [   GrainW-1:0] pending_grain_i,
    input logic         [   GrainW-1:0] grain_i,

    output logic [GrainW-1:0] retire_grain_o
);

  logic retired_q;
  logic [EpochW-1:0] retired_epoch_q;
  logic [GrainW-1:0] grain_q;
  logic [GrainW-1:0] idle_grain_q;
  logic [GrainW-1:0] span_start;
  logic idle;
  logic [GrainW-1:0] idle_ahead;
  logic idle_follow;
  logic [GrainW-1:0] retire_grain_q;

  // Round a grain down to the first grain of its packet span
  function automatic logic [GrainW-1:0] span_first(logic [GrainW-1:0] grain, span_e span);
    unique case (span)
      Span16:  return grain & ~GrainW'(1);
      Span32:  return grain & ~GrainW'(3);
      default: return grain;
    endcase
  endfunction

  // Wait a cycle for the cluster's item grain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= 1'b0;
      retired_epoch_q <= '0;
    end else begin
      retired_q <= retire_i.valid;
      retired_epoch_q <= retire_i.epoch;
    end
  end

  assign span_start = span_first(item_grain_i, span_i[retired_epoch_q]);

  // Follow ingest while no item is in flight. The oldest item that ingest still holds carries no
  // grain before the first grain of its packet span. With none held, round g has started, so
  // every earlier round has been issued and the grain before g is the oldest that an item can
  // still carry. Both inputs come late, so the candidate is registered first, which only delays
  // the retired grain.
  //
  // Register ingest's grain before its decrement. The grain only counts up, so a grain a cycle
  // old can only hold the retired grain back, never move it past an item that ingest issues.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grain_q <= '0;
      idle_grain_q <= '0;
    end else begin
      grain_q <= grain_i;
      idle_grain_q <= pending_i.valid ? span_first(
          pending_grain_i, span_i[pending_i.epoch]
      ) : grain_q - 1'b1;
    end
  end

  assign idle = (epoch_busy_i == '0) && !retire_i.valid && !retired_q;
  assign idle_ahead = idle_grain_q - retire_grain_q;

  // Follow ingest by any distance, forward or back, except one grain back. That step only says
  // that ingest holds no item of the latest round, whose items have all retired, and taking it
  // would reopen entries that the last item closed. A larger move comes from a sequence jump, a
  // geometry change or a start far from the reset value.
  assign idle_follow = idle && (idle_ahead != '0) && (idle_ahead != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_grain_q <= '0;
    end else if (retired_q) begin
      retire_grain_q <= span_start;
    end else if (idle_follow) begin
      retire_grain_q <= idle_grain_q;
    end
  end

  assign retire_grain_o = retire_grain_q;

  `NSP_ASSERT(RetiredItemTaken, retired_q |=> retire_grain_o == $past(span_start))
  `NSP_ASSERT(HeldWhileBusy, epoch_busy_i != '0 && !retired_q |=> $stable(retire_grain_o))
  `NSP_ASSERT(IdleFollowsIngest, idle |=> retire_grain_o - $past(idle_grain_q) <= GrainW'(1))
  `NSP_ASSERT_KNOWN(RetireGrainKnown, retire_grain_o)

endmodule
