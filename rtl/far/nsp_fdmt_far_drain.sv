// Far engine layout barrier

`include "nsp_assert.svh"

module nsp_fdmt_far_drain
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  config_t [   NumEpochs-1:0] config_i,
    // Header waiting at the input
    input  logic                       header_valid_i,
    input  logic    [      EpochW-1:0] header_epoch_i,
    input  logic                       header_last_i,
    input  logic                       header_take_i,
    // Work of the items taken before it
    input  logic                       busy_i,
    input  logic    [       MarkW-1:0] written_i,
    input  logic    [       MarkW-1:0] answered_i,
    input  logic    [RetireCountW-1:0] boxcar_retired_i,
    output logic                       hold_o
);

  // The layout takes a few fields of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic layout_t layout_of(config_t config_word);
    layout_t layout;
    layout.channels_log2 = config_word.channels_log2;
    layout.delay_log2 = config_word.delay_log2;
    layout.plan_bank = config_word.plan_bank;
    layout.data_base = config_word.data_base;
    layout.beam_stride = config_word.beam_stride;
    return layout;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  layout_t layout_q;
  logic layout_valid_q;
  logic [EpochW-1:0] epoch_q;
  logic [NumEpochs-1:0] moved_q;
  logic fresh_q;
  logic [RetireCountW-1:0] sent_q;
  logic drained_q;
  logic new_epoch;

  // Keep the layout and epoch of the latest item taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layout_q <= '0;
      layout_valid_q <= 1'b0;
      epoch_q <= '0;
      sent_q <= '0;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= !header_take_i;
      if (header_take_i) begin
        layout_q <= layout_of(config_i[header_epoch_i]);
        layout_valid_q <= 1'b1;
        epoch_q <= header_epoch_i;
        sent_q <= sent_q + RetireCountW'(!header_last_i);
      end
    end
  end

  // Compare every epoch's layout with it a cycle ahead of use, so the wide compare ends at a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= '0;
    end else begin
      for (int unsigned epoch = 0; epoch < NumEpochs; epoch++) begin
        moved_q[epoch] <= layout_valid_q && layout_of(config_i[epoch]) != layout_q;
      end
    end
  end

  // Drained once the far engine's own merges are idle, every far write has its response and the
  // boxcar has retired every item sent to it, which includes the responses to its writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else begin
      drained_q <= !busy_i && written_i == answered_i && sent_q == boxcar_retired_i;
    end
  end

  // Hold the first header of an epoch that moves the layout until the old layout has drained.
  // A header right after a take waits one cycle, because moved_q still compares with the layout
  // of the item before.
  assign new_epoch = header_valid_i && header_epoch_i != epoch_q;
  assign hold_o = new_epoch && (!fresh_q || (moved_q[header_epoch_i] && !drained_q));

  `NSP_ASSERT(NoTakeWhileHeld, hold_o |-> !header_take_i)
  `NSP_ASSERT(RetiredNeverAhead, RetireCountW'(sent_q - boxcar_retired_i) < RetireCountW'(128))
  `NSP_ASSERT(NoNewLayoutBeforeDrain,
              header_take_i && new_epoch && moved_q[header_epoch_i] |-> drained_q)

  // Hold a header at a layout change
  `NSP_COVER(CoverLayoutHold, hold_o && fresh_q && moved_q[header_epoch_i])

endmodule
