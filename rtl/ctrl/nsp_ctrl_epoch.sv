// Configuration epochs

`include "nsp_assert.svh"

module nsp_ctrl_epoch
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
#(
    parameter int unsigned InflightW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Shadow configuration and commit
    input config_t        shadow_config_i,
    input logic    [15:0] shadow_frame_grains_i,
    input logic           commit_request_i,
    input logic           frame_tick_i,
    input logic           mask_ready_i,
    input logic           beam_ready_i,
    input logic           any_enabled_i,

    // Item tracking
    input epoch_pulse_t issue_i,
    input epoch_pulse_t retire_i,

    // Applied configuration
    output config_t              config_o          [NumEpochs],
    output logic    [       3:0] delay_log2_o,
    output span_e                span_o,
    output logic    [       3:0] epoch_delay_log2_o[NumEpochs],
    output span_e                epoch_span_o      [NumEpochs],
    output logic    [EpochW-1:0] epoch_o,
    output logic    [      15:0] frame_grains_o,
    output logic                 apply_o,
    output logic                 shape_change_o,
    output logic    [EpochW-1:0] next_epoch_o,

    // Status
    output logic                 commit_pending_o,
    output logic                 commit_blocked_o,
    output logic [          1:0] plan_busy_o,
    output logic [NumEpochs-1:0] epoch_busy_o
);

  typedef struct packed {
    logic [3:0] delay_log2;
    span_e      span;
    logic       plan_bank;
  } fields_t;

  localparam fields_t FieldsReset = '{
      delay_log2: ConfigReset.delay_log2,
      span: ConfigReset.span,
      plan_bank: ConfigReset.plan_bank
  };

  config_t config_q[NumEpochs];
  config_t current_q;
  logic [$bits(fields_t)-1:0] fields_inverse_q[NumEpochs];
  fields_t fields[NumEpochs];
  logic [InflightW-1:0] inflight_q[NumEpochs];
  logic [EpochW-1:0] epoch_q;
  logic [EpochW-1:0] next_epoch;
  logic [15:0] frame_grains_q;
  logic pending_q;
  logic slot_free;
  logic apply;
  logic shape_change;

  assign next_epoch = epoch_q + 1'b1;

  // Mark epochs with work in flight
  always_comb begin
    for (int e = 0; e < NumEpochs; e++) begin
      epoch_busy_o[e] = (inflight_q[e] != '0) || (issue_i.valid && issue_i.epoch == EpochW'(e));
    end
  end

  // Mark plan banks in use
  always_comb begin
    plan_busy_o = '0;
    for (int e = 0; e < NumEpochs; e++) begin
      if (epoch_busy_o[e]) begin
        plan_busy_o[fields[e].plan_bank] = 1'b1;
      end
    end
    if (any_enabled_i) begin
      plan_busy_o[current_q.plan_bank] = 1'b1;
    end
  end

  // Apply a pending commit at a frame boundary
  assign slot_free = !epoch_busy_o[next_epoch];
  assign apply = pending_q && frame_tick_i && slot_free && mask_ready_i && beam_ready_i;

  // Prime every enabled beam when stored history changes shape or scale, or moves in memory
  assign shape_change = (shadow_config_i.beams_log2 != current_q.beams_log2)
      || (shadow_config_i.channels_log2 != current_q.channels_log2)
      || (shadow_config_i.delay_log2 != current_q.delay_log2)
      || (shadow_config_i.span != current_q.span)
      || (shadow_config_i.plan_bank != current_q.plan_bank)
      || (shadow_config_i.far_shift != current_q.far_shift)
      || (shadow_config_i.data_base != current_q.data_base)
      || (shadow_config_i.beam_stride != current_q.beam_stride);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      epoch_q <= '0;
      frame_grains_q <= ResetFrameGrains;
      for (int e = 0; e < NumEpochs; e++) begin
        config_q[e] <= ConfigReset;
      end
    end else begin
      if (apply) begin
        pending_q <= 1'b0;
      end else if (commit_request_i) begin
        pending_q <= 1'b1;
      end
      if (apply) begin
        epoch_q <= next_epoch;
        frame_grains_q <= shadow_frame_grains_i;
        config_q[next_epoch] <= shadow_config_i;
      end
    end
  end

  // Keep the current epoch's configuration, and the fields that the unit reads per epoch, in
  // registers of their own for the unit's logic, so that the epoch slots drive config_o alone. The
  // per-epoch copies are kept inverted so that synthesis does not merge them with the slots.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= ConfigReset;
      for (int e = 0; e < NumEpochs; e++) begin
        fields_inverse_q[e] <= ~FieldsReset;
      end
    end else if (apply) begin
      current_q <= shadow_config_i;
      fields_inverse_q[next_epoch] <= ~{
        shadow_config_i.delay_log2, shadow_config_i.span, shadow_config_i.plan_bank
      };
    end
  end

  always_comb begin
    for (int e = 0; e < NumEpochs; e++) begin
      fields[e] = fields_t'(~fields_inverse_q[e]);
      epoch_delay_log2_o[e] = fields[e].delay_log2;
      epoch_span_o[e] = fields[e].span;
    end
  end

  // Count items in flight per epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NumEpochs; e++) begin
        inflight_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NumEpochs; e++) begin
        if ((issue_i.valid && issue_i.epoch == EpochW'(e))
            && !(retire_i.valid && retire_i.epoch == EpochW'(e))) begin
          inflight_q[e] <= inflight_q[e] + 1'b1;
        end else if (!(issue_i.valid && issue_i.epoch == EpochW'(e))
                     && (retire_i.valid && retire_i.epoch == EpochW'(e))) begin
          inflight_q[e] <= inflight_q[e] - 1'b1;
        end
      end
    end
  end

  assign config_o = config_q;
  assign delay_log2_o = current_q.delay_log2;
  assign span_o = current_q.span;
  assign epoch_o = epoch_q;
  assign frame_grains_o = frame_grains_q;
  assign apply_o = apply;
  assign shape_change_o = shape_change;
  assign next_epoch_o = next_epoch;
  assign commit_pending_o = pending_q;
  assign commit_blocked_o = pending_q && !(slot_free && mask_ready_i && beam_ready_i);

  // Item accounting
  `NSP_ASSERT(IssueNeverOldestSlot, issue_i.valid |-> issue_i.epoch != next_epoch)
  `NSP_ASSERT(
      RetireNeedsItem,
      retire_i.valid |-> inflight_q[retire_i.epoch] != '0 || (issue_i.valid && issue_i.epoch == retire_i.epoch))
  `NSP_ASSERT(
      InflightNoOverflow,
      issue_i.valid |-> inflight_q[issue_i.epoch] != '1 || (retire_i.valid && retire_i.epoch == issue_i.epoch))
  `NSP_ASSERT(ApplyOnlyToFreeSlot, apply |-> inflight_q[next_epoch] == '0)
  `NSP_ASSERT(ApplyClearsPending, apply |=> !pending_q)
  `NSP_ASSERT(ApplyOnFrameTick, apply |-> frame_tick_i)
  `NSP_ASSERT(CurrentFollowsEpoch, current_q == config_q[epoch_q])
  for (genvar e = 0; e < NumEpochs; e++) begin : gen_fields_check
    `NSP_ASSERT(FieldsFollowSlot,
                fields[e] == {config_q[e].delay_log2, config_q[e].span, config_q[e].plan_bank})
  end
  `NSP_ASSERT_KNOWN(EpochKnown, epoch_o)


  // Hold a commit while its epoch slot is busy
  `NSP_COVER(CoverCommitWaits, pending_q && frame_tick_i && !slot_free)

endmodule
