// Control register file

`include "nsp_assert.svh"

module nsp_ctrl_regs
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                  request_valid_i,
    input  logic                  request_write_i,
    input  logic [  ApbAddrW-1:0] request_addr_i,
    input  logic [  ApbDataW-1:0] request_wdata_i,
    input  logic [ApbDataW/8-1:0] request_strb_i,
    output logic                  response_valid_o,
    output logic [  ApbDataW-1:0] response_rdata_o,
    output logic                  response_error_o,

    // Shadow configuration and commit
    output config_t                 shadow_config_o,
    output logic    [         15:0] shadow_frame_grains_o,
    output logic    [ MaxBeams-1:0] shadow_enable_o,
    output logic                    commit_request_o,
    input  logic                    commit_pending_i,
    input  logic                    commit_blocked_i,
    input  logic    [   EpochW-1:0] epoch_i,
    input  logic    [          1:0] plan_busy_i,
    input  logic    [NumEpochs-1:0] epoch_busy_i,
    input  logic                    init_done_i,

    // Plan window
    output logic                  plan_request_o,
    output logic                  plan_write_o,
    output logic                  plan_bank_o,
    output logic [PlanIndexW-1:0] plan_index_o,
    output logic [ PlanWordW-1:0] plan_word_o,
    output logic [  ApbDataW-1:0] plan_wdata_o,
    input  logic                  plan_done_i,
    input  logic [  ApbDataW-1:0] plan_rdata_i,
    input  logic                  plan_error_i,

    // Mask window
    output logic                 mask_request_o,
    output logic                 mask_write_o,
    output logic [MaskWordW-1:0] mask_word_o,
    output logic [ ApbDataW-1:0] mask_wdata_o,
    input  logic                 mask_done_i,
    input  logic [ ApbDataW-1:0] mask_rdata_i,
    input  logic                 mask_error_i,

    // Counter window
    output counter_read_t        counter_read_o,
    input  logic          [31:0] counter_data_i,

    // Beam state window and commands
    output logic                       beam_request_o,
    output logic          [ BeamW-1:0] beam_select_o,
    input  logic                       beam_done_i,
    input  beam_state_e                beam_state_i,
    input  logic          [GrainW-1:0] beam_prime_start_i,
    output beam_command_t              beam_command_o,

    // Error log queue
    input  logic                       log_valid_i,
    input  log_entry_t                 log_head_i,
    input  logic       [LogLevelW-1:0] log_level_i,
    input  logic       [         31:0] log_overflow_i,
    output logic                       log_pop_o,
    output logic                       log_overflow_clear_o,
    output logic                       log_close_o,
    input  logic                       log_close_busy_i,

    // Host ring
    output ring_config_t                  ring_config_o,
    input  logic         [RingIndexW-1:0] ring_write_index_i,
    input  logic                          ring_fault_i,
    output logic                          ring_clear_o,

    // Fault limits and scrub progress
    output fault_limits_t        fault_limits_o,
    output fault_limits_t        fault_limits_port_o,
    input  logic          [31:0] scrub_words_i,

    // Interrupts
    input  logic [NumIrq-1:0] irq_raw_i,
    output logic              irq_o
);

  typedef enum logic [2:0] {
    StateIdle,
    StatePlan,
    StateMask,
    StateCounter,
    StateBeam,
    StateCheckLow,
    StateCheckHigh,
    StateCheckExtent
  } state_e;

  localparam int unsigned CounterWaitW = $clog2(CounterLatency + 1);

  state_e state_q;
  state_e state_d;

  logic plan_bank_q;
  logic plan_bank_d;
  logic [PlanIndexW-1:0] plan_index_q;
  logic [PlanIndexW-1:0] plan_index_d;
  logic [PlanWordW-1:0] plan_word_q;
  logic [PlanWordW-1:0] plan_word_d;
  logic [MaskWordW-1:0] mask_word_q;
  logic [MaskWordW-1:0] mask_word_d;
  logic [BeamW-1:0] counter_beam_q;
  logic [BeamW-1:0] counter_beam_d;
  logic [CounterIndexW-1:0] counter_index_q;
  logic [CounterIndexW-1:0] counter_index_d;
  logic [CounterWaitW-1:0] counter_wait_q;
  logic [CounterWaitW-1:0] counter_wait_d;
  logic beam_prime_read_q;
  logic beam_prime_read_d;

  logic plan_request_q;
  logic plan_request_d;
  logic plan_write_q;
  logic plan_write_d;
  logic [ApbDataW-1:0] plan_wdata_q;
  logic mask_request_q;
  logic mask_request_d;
  logic mask_write_q;
  logic mask_write_d;
  logic [ApbDataW-1:0] mask_wdata_q;
  logic counter_request_q;
  logic counter_request_d;
  logic beam_request_q;
  logic beam_request_d;
  logic [BeamW-1:0] counter_beam_port_inverse_q;
  logic [CounterIndexW-1:0] counter_index_port_inverse_q;

  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] image;
  logic [ApbDataW-1:0] local_image;
  logic [ApbDataW-1:0] shadow_image;
  logic [ApbDataW-1:0] host_image;
  logic [ApbDataW-1:0] merged;
  logic [ApbDataW-1:0] written_ones;
  logic local_mapped;
  logic shadow_mapped;
  logic host_mapped;
  logic mapped;
  logic full_strobe;
  logic mode_legal;
  logic counter_legal;
  logic plain_write;
  logic commit_request;

  // Final plan entry check of a commit
  logic [MaxBeams-1:0] beam_in_mode;
  logic any_configured;
  logic checking;
  logic [PlanIndexW-1:0] final_index;
  logic [ApbDataW-1:0] check_low_q;
  logic [ApbDataW-1:0] check_low_d;
  logic check_error_q;
  logic check_error_d;
  // Only the row fields of the final entry are checked
  /* verilator lint_off UNUSEDSIGNAL */
  plan_entry_t final_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [12:0] final_max_row;
  logic [12:0] final_low_row;
  logic final_ok;

  // Extent entry check of a commit
  logic [PlanIndexW-1:0] extent_index;
  logic [1:0] check_word_q;
  logic [1:0] check_word_d;
  logic [2:0][ApbDataW-1:0] extent_words_q;
  logic [2:0][ApbDataW-1:0] extent_words_d;
  // The reserved bits of the extent entry are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  plan_extent_t extent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic extent_ok;

  // Expand byte strobes
  always_comb begin
    for (int unsigned i = 0; i < ApbDataW / 8; i++) begin
      byte_mask[8*i+:8] = {8{request_strb_i[i]}};
    end
  end

  assign full_strobe = &request_strb_i;

  // Shadowed configuration
  nsp_ctrl_shadow_regs u_shadow (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(plain_write),
      .addr_i(request_addr_i),
      .wdata_i(request_wdata_i),
      .byte_mask_i(byte_mask),
      .image_o(shadow_image),
      .mapped_o(shadow_mapped),
      .shadow_config_o(shadow_config_o),
      .shadow_frame_grains_o(shadow_frame_grains_o),
      .shadow_enable_o(shadow_enable_o),
      .mode_legal_o(mode_legal)
  );

  // Fault, ring, interrupt and log registers
  nsp_ctrl_host_regs u_host (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(plain_write),
      .addr_i(request_addr_i),
      .wdata_i(request_wdata_i),
      .byte_mask_i(byte_mask),
      .image_o(host_image),
      .mapped_o(host_mapped),
      .beam_select_o(beam_select_o),
      .beam_command_o(beam_command_o),
      .fault_limits_o(fault_limits_o),
      .fault_limits_port_o(fault_limits_port_o),
      .scrub_words_i(scrub_words_i),
      .ring_config_o(ring_config_o),
      .ring_write_index_i(ring_write_index_i),
      .ring_fault_i(ring_fault_i),
      .ring_clear_o(ring_clear_o),
      .log_valid_i(log_valid_i),
      .log_head_i(log_head_i),
      .log_level_i(log_level_i),
      .log_overflow_i(log_overflow_i),
      .log_pop_o(log_pop_o),
      .log_overflow_clear_o(log_overflow_clear_o),
      .log_close_o(log_close_o),
      .log_close_busy_i(log_close_busy_i),
      .irq_raw_i(irq_raw_i),
      .irq_o(irq_o)
  );

  // Check the counter index
  always_comb begin
    case (counter_e'(counter_index_q))
      CountReceived,
      CountFlaggedGap,
      CountFlaggedReject,
      CountFlaggedShort,
      CountFlaggedOff,
      CountFlaggedQuar,
      CountDuplicate,
      CountLate,
      CountCrcFail,
      CountHeaderFail,
      CountDroppedOff,
      CountExcised,
      CountMasked,
      CountSaturated,
      CountMinCountMiss,
      CountCandOverflow,
      CountTriggerOverflow,
      CountTriggerHoldoff,
      CountCandidates,
      CountTriggers:
      counter_legal = 1'b1;
      default: counter_legal = 1'b0;
    endcase
  end


  // Find the enabled beams that the shadow mode configures
  always_comb begin
    for (int unsigned b = 0; b < MaxBeams; b++) begin
      beam_in_mode[b] = b < (32'd1 << shadow_config_o.beams_log2);
    end
  end

  assign any_configured = |(shadow_enable_o & beam_in_mode);

  // Check the final entry of the plan bank that the shadow mode selects
  assign checking = state_q == StateCheckLow || state_q == StateCheckHigh
      || state_q == StateCheckExtent;
  assign final_index = PlanIndexW'((32'd1 << shadow_config_o.channels_log2) - 2);
  assign final_entry = plan_entry_t'({64'd0, plan_rdata_i, check_low_q});
  assign final_max_row = 13'((32'd1 << shadow_config_o.delay_log2) - 1);
  assign final_low_row = 13'(32'd1 << (shadow_config_o.delay_log2 - 1'b1));
  assign final_ok = final_entry.max_row == final_max_row
      && final_entry.low_row_level1 == final_low_row
      && final_entry.low_row_level2 == final_low_row;

  // Check the extent entry against each beam's share of the near history. The configured beams
  // share every level evenly, so a share is the level's size shifted right by BEAMS_LOG2.
  assign extent_index = PlanIndexW'((32'd1 << shadow_config_o.channels_log2) - 1);
  assign extent = plan_extent_t'({
    plan_rdata_i, extent_words_q[2], extent_words_q[1], extent_words_q[0]
  });
  assign extent_ok = 32'(extent.tail_words_level0) <= (NearLevel0Words >> shadow_config_o.beams_log2)
      && 32'(extent.tail_words_level1) <= (NearLevel1Words >> shadow_config_o.beams_log2)
      && 32'(extent.tail_words_level2) <= (NearLevel2Words >> shadow_config_o.beams_log2)
      && 32'(extent.pointer_words_level0) <= (NearLevel0Slots >> shadow_config_o.beams_log2)
      && 32'(extent.pointer_words_level1) <= (NearLevel1Slots >> shadow_config_o.beams_log2)
      && 32'(extent.pointer_words_level2) <= (NearLevel2Slots >> shadow_config_o.beams_log2);

  // Read identification, status and the window registers
  always_comb begin
    local_image  = '0;
    local_mapped = 1'b1;
    unique case (request_addr_i)
      RegId: local_image = IdValue;
      RegVersion: local_image = VersionValue;
      RegControl: local_image = '0;
      RegStatus: begin
        local_image[StatusInitDoneBit] = init_done_i;
        local_image[StatusCommitPendingBit] = commit_pending_i;
        local_image[StatusCommitBlockedBit] = commit_blocked_i;
        local_image[StatusEpochLsb+:EpochW] = epoch_i;
        local_image[StatusPlanBusyLsb+:2] = plan_busy_i;
        local_image[StatusEpochBusyLsb+:NumEpochs] = epoch_busy_i;
      end
      RegBeamState: local_image = '0;
      RegBeamPrimeStart: local_image = '0;
      RegPlanAddress: begin
        local_image[PlanWordLsb+:PlanWordW] = plan_word_q;
        local_image[PlanIndexLsb+:PlanIndexW] = plan_index_q;
        local_image[PlanBankBit] = plan_bank_q;
      end
      RegPlanData: local_image = '0;
      RegMaskAddress: local_image[MaskWordW-1:0] = mask_word_q;
      RegMaskData: local_image = '0;
      RegCounterSelect: begin
        local_image[CounterBeamLsb+:BeamW] = counter_beam_q;
        local_image[CounterIndexLsb+:CounterIndexW] = counter_index_q;
      end
      RegCounterData: local_image = '0;
      default: local_mapped = 1'b0;
    endcase
  end

  assign image = local_image | shadow_image | host_image;
  assign mapped = local_mapped || shadow_mapped || host_mapped;
  assign merged = (image & ~byte_mask) | (request_wdata_i & byte_mask);
  assign written_ones = request_wdata_i & byte_mask;

  // Decode one access
  always_comb begin
    state_d = state_q;
    plan_bank_d = plan_bank_q;
    plan_index_d = plan_index_q;
    plan_word_d = plan_word_q;
    mask_word_d = mask_word_q;
    counter_beam_d = counter_beam_q;
    counter_index_d = counter_index_q;
    counter_wait_d = counter_wait_q;
    beam_prime_read_d = beam_prime_read_q;
    check_low_d = check_low_q;
    check_error_d = check_error_q;
    check_word_d = check_word_q;
    extent_words_d = extent_words_q;
    plan_request_d = 1'b0;
    plan_write_d = plan_write_q;
    mask_request_d = 1'b0;
    mask_write_d = mask_write_q;
    counter_request_d = 1'b0;
    beam_request_d = 1'b0;
    commit_request = 1'b0;
    plain_write = 1'b0;
    response_valid_o = 1'b0;
    response_rdata_o = '0;
    response_error_o = 1'b0;

    unique case (state_q)
      StateIdle: begin
        if (request_valid_i) begin
          response_valid_o = 1'b1;
          response_rdata_o = request_write_i ? '0 : image;
          if (!mapped) begin
            response_error_o = 1'b1;
          end else if (shadow_mapped && request_write_i && commit_pending_i) begin
            // Refuse shadow writes so the pending commit applies exactly what it was given
            response_error_o = 1'b1;
          end else if (request_addr_i == RegPlanData) begin
            response_valid_o = 1'b0;
            if (!init_done_i || (request_write_i && (!full_strobe || plan_busy_i[plan_bank_q])))
            begin
              response_valid_o = 1'b1;
              response_error_o = 1'b1;
            end else begin
              plan_request_d = 1'b1;
              plan_write_d = request_write_i;
              state_d = StatePlan;
            end
          end else if (request_addr_i == RegMaskData) begin
            response_valid_o = 1'b0;
            if (!init_done_i || (request_write_i && (!full_strobe || commit_pending_i))) begin
              response_valid_o = 1'b1;
              response_error_o = 1'b1;
            end else begin
              mask_request_d = 1'b1;
              mask_write_d = request_write_i;
              state_d = StateMask;
            end
          end else if (request_addr_i == RegCounterData) begin
            if (!request_write_i) begin
              response_valid_o = 1'b0;
              if (!init_done_i || !counter_legal) begin
                response_valid_o = 1'b1;
                response_error_o = 1'b1;
              end else begin
                counter_request_d = 1'b1;
                counter_wait_d = CounterWaitW'(CounterLatency);
                state_d = StateCounter;
              end
            end
          end else if (!request_write_i
                       && (request_addr_i == RegBeamState
                           || request_addr_i == RegBeamPrimeStart)) begin
            response_valid_o = 1'b0;
            beam_request_d = 1'b1;
            beam_prime_read_d = request_addr_i == RegBeamPrimeStart;
            state_d = StateBeam;
          end else if (request_write_i) begin
            plain_write = 1'b1;
            unique case (request_addr_i)
              RegControl: begin
                if (written_ones[ControlCommitBit] && !commit_pending_i) begin
                  if (!mode_legal) begin
                    response_error_o = 1'b1;
                  end else if (any_configured) begin
                    // Read words 0 and 1 of the final entry before the commit is taken
                    response_valid_o = 1'b0;
                    plan_request_d = 1'b1;
                    plan_write_d = 1'b0;
                    check_error_d = 1'b0;
                    state_d = StateCheckLow;
                  end else begin
                    commit_request = 1'b1;
                  end
                end
              end
              RegPlanAddress: begin
                plan_word_d  = merged[PlanWordLsb+:PlanWordW];
                plan_index_d = merged[PlanIndexLsb+:PlanIndexW];
                plan_bank_d  = merged[PlanBankBit];
              end
              RegMaskAddress: mask_word_d = merged[MaskWordW-1:0];
              RegCounterSelect: begin
                counter_beam_d  = merged[CounterBeamLsb+:BeamW];
                counter_index_d = merged[CounterIndexLsb+:CounterIndexW];
              end
              default: ;
            endcase
          end
        end
      end

      StatePlan: begin
        if (plan_done_i) begin
          response_valid_o = 1'b1;
          response_rdata_o = plan_write_q ? '0 : plan_rdata_i;
          response_error_o = plan_error_i;
          {plan_index_d, plan_word_d} = {plan_index_q, plan_word_q} + 1'b1;
          state_d = StateIdle;
        end
      end

      StateMask: begin
        if (mask_done_i) begin
          response_valid_o = 1'b1;
          response_rdata_o = mask_write_q ? '0 : mask_rdata_i;
          response_error_o = mask_error_i;
          mask_word_d = mask_word_q + 1'b1;
          state_d = StateIdle;
        end
      end

      StateCounter: begin
        counter_wait_d = counter_wait_q - 1'b1;
        if (counter_wait_q == '0) begin
          response_valid_o = 1'b1;
          response_rdata_o = counter_data_i;
          state_d = StateIdle;
        end
      end

      StateCheckLow: begin
        if (plan_done_i) begin
          check_low_d = plan_rdata_i;
          check_error_d = plan_error_i;
          plan_request_d = 1'b1;
          state_d = StateCheckHigh;
        end
      end

      StateCheckHigh: begin
        if (plan_done_i) begin
          if (final_ok && !check_error_q && !plan_error_i) begin
            // Read the four words of the extent entry next
            plan_request_d = 1'b1;
            check_word_d = '0;
            state_d = StateCheckExtent;
          end else begin
            response_valid_o = 1'b1;
            response_error_o = 1'b1;
            state_d = StateIdle;
          end
        end
      end

      StateCheckExtent: begin
        if (plan_done_i && check_word_q != 2'd3) begin
          extent_words_d[check_word_q] = plan_rdata_i;
          check_error_d = check_error_q || plan_error_i;
          check_word_d = check_word_q + 1'b1;
          plan_request_d = 1'b1;
        end else if (plan_done_i) begin
          response_valid_o = 1'b1;
          if (extent_ok && !check_error_q && !plan_error_i && !commit_pending_i) begin
            commit_request = 1'b1;
          end else begin
            response_error_o = 1'b1;
          end
          state_d = StateIdle;
        end
      end

      StateBeam: begin
        if (beam_done_i) begin
          response_valid_o = 1'b1;
          response_rdata_o = beam_prime_read_q ? beam_prime_start_i : 32'(beam_state_i);
          state_d = StateIdle;
        end
      end

      default: state_d = StateIdle;
    endcase
  end

  // Update the register state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      plan_bank_q <= 1'b0;
      plan_index_q <= '0;
      plan_word_q <= '0;
      mask_word_q <= '0;
      counter_beam_q <= '0;
      counter_index_q <= '0;
      counter_wait_q <= '0;
      beam_prime_read_q <= 1'b0;
      plan_request_q <= 1'b0;
      plan_write_q <= 1'b0;
      plan_wdata_q <= '0;
      mask_request_q <= 1'b0;
      mask_write_q <= 1'b0;
      mask_wdata_q <= '0;
      counter_request_q <= 1'b0;
      beam_request_q <= 1'b0;
      check_low_q <= '0;
      check_error_q <= 1'b0;
      check_word_q <= '0;
      extent_words_q <= '0;
    end else begin
      state_q <= state_d;
      plan_bank_q <= plan_bank_d;
      plan_index_q <= plan_index_d;
      plan_word_q <= plan_word_d;
      mask_word_q <= mask_word_d;
      counter_beam_q <= counter_beam_d;
      counter_index_q <= counter_index_d;
      counter_wait_q <= counter_wait_d;
      beam_prime_read_q <= beam_prime_read_d;
      plan_request_q <= plan_request_d;
      plan_write_q <= plan_write_d;
      mask_request_q <= mask_request_d;
      mask_write_q <= mask_write_d;
      counter_request_q <= counter_request_d;
      beam_request_q <= beam_request_d;
      check_low_q <= check_low_d;
      check_error_q <= check_error_d;
      check_word_q <= check_word_d;
      extent_words_q <= extent_words_d;
      if (plan_request_d) begin
        plan_wdata_q <= request_wdata_i;
      end
      if (mask_request_d) begin
        mask_wdata_q <= request_wdata_i;
      end
    end
  end

  // Drive the table and window requests
  assign plan_request_o = plan_request_q;
  assign plan_write_o = plan_write_q;
  assign plan_bank_o = checking ? shadow_config_o.plan_bank : plan_bank_q;
  always_comb begin
    plan_index_o = plan_index_q;
    plan_word_o  = plan_word_q;
    unique case (state_q)
      StateCheckLow: begin
        plan_index_o = final_index;
        plan_word_o  = '0;
      end
      StateCheckHigh: begin
        plan_index_o = final_index;
        plan_word_o  = PlanWordW'(1);
      end
      StateCheckExtent: begin
        plan_index_o = extent_index;
        plan_word_o  = PlanWordW'(check_word_q);
      end
      default: ;
    endcase
  end

  assign plan_wdata_o = plan_wdata_q;
  assign mask_request_o = mask_request_q;
  assign mask_write_o = mask_write_q;
  assign mask_word_o = mask_word_q;
  assign mask_wdata_o = mask_wdata_q;

  // Drive the counter select port from a copy of its own, because the select also fans out to the
  // index check and the read image. The copy is kept inverted so that synthesis does not merge it
  // with the select.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_beam_port_inverse_q  <= '1;
      counter_index_port_inverse_q <= '1;
    end else begin
      counter_beam_port_inverse_q  <= ~counter_beam_d;
      counter_index_port_inverse_q <= ~counter_index_d;
    end
  end

  assign counter_read_o = '{
          valid: counter_request_q,
          beam: ~counter_beam_port_inverse_q,
          index: ~counter_index_port_inverse_q
      };
  assign beam_request_o = beam_request_q;
  assign commit_request_o = commit_request;

  // Window handshakes
  `NSP_ASSERT(RequestOnlyWhenIdle, request_valid_i |-> state_q == StateIdle)
  `NSP_ASSERT(PlanDoneOnlyWhenWaiting, plan_done_i |-> state_q == StatePlan || checking)
  `NSP_ASSERT(CheckOnlyReads, checking && plan_request_q |-> !plan_write_q)
  `NSP_ASSERT(MaskDoneOnlyWhenWaiting, mask_done_i |-> state_q == StateMask)
  `NSP_ASSERT(BeamDoneOnlyWhenWaiting, beam_done_i |-> state_q == StateBeam)
  `NSP_ASSERT(PlanWriteNeverBusy, plan_request_q && plan_write_q |-> !plan_busy_i[plan_bank_q])
  `NSP_ASSERT(CommitNeedsLegalMode, commit_request |-> mode_legal && !commit_pending_i)
  `NSP_ASSERT(OneOwnerPerAddress, $onehot0({local_mapped, shadow_mapped, host_mapped}))
  `NSP_ASSERT_KNOWN(ResponseValidKnown, response_valid_o)
  `NSP_ASSERT(CounterPortFollows,
              counter_read_o.beam == counter_beam_q && counter_read_o.index == counter_index_q)


  // Refused accesses
  `NSP_COVER(CoverErrorUnmapped, state_q == StateIdle && request_valid_i && !mapped)
  `NSP_COVER(CoverErrorShadowPending, state_q == StateIdle && request_valid_i && mapped
             && shadow_mapped && request_write_i && commit_pending_i)
  `NSP_COVER(CoverErrorPlanBusy, state_q == StateIdle && request_valid_i && request_write_i
             && request_addr_i == RegPlanData && plan_busy_i[plan_bank_q])
  `NSP_COVER(CoverErrorMode, state_q == StateIdle && request_valid_i && request_write_i
             && request_addr_i == RegControl && written_ones[ControlCommitBit]
             && !commit_pending_i && !mode_legal)
  `NSP_COVER(CoverErrorPlanCheck, state_q == StateCheckHigh && plan_done_i && response_error_o)
  `NSP_COVER(CoverErrorExtentCheck, state_q == StateCheckExtent && plan_done_i && !extent_ok
             && check_word_q == 2'd3)

endmodule
