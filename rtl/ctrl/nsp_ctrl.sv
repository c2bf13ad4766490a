// Control unit

`include "nsp_assert.svh"

module nsp_ctrl
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pslverr_o,

    // Grain count and frame boundary from ingest
    input logic [GrainW-1:0] grain_i,
    input logic              frame_tick_i,

    // Configuration epochs
    output config_t                   config_o      [NumEpochs],
    output logic         [EpochW-1:0] epoch_o,
    output logic         [      15:0] frame_grains_o,
    input  epoch_pulse_t              issue_i,
    input  epoch_pulse_t              retire_i,

    // Oldest item that ingest holds and has not issued yet
    input epoch_pulse_t              pending_i,
    input logic         [GrainW-1:0] pending_grain_i,

    // Beam state lookup, and the end of the reaction to a confirmed jump
    input  beam_query_t beam_query_i,
    output beam_reply_t beam_reply_o,
    output logic        jump_taken_o,

    // Plan banks
    input  plan_read_t  plan_read_i,
    output logic        plan_valid_o,
    output plan_entry_t plan_data_o,
    output logic        plan_poison_o,

    // Host mask
    input  mask_read_t        mask_read_i,
    output logic              mask_valid_o,
    output logic       [31:0] mask_data_o,

    // Unit counters
    output counter_read_t        counter_read_o,
    input  logic          [31:0] counter_data_i,

    // Memory initialization
    output logic init_o,
    input  logic init_done_i,
    output logic init_busy_o,

    // Error events, and the grains after the first that each also covers
    input  logic                          error_valid_i,
    output logic                          error_ready_o,
    input  error_event_t                  error_i,
    input  logic         [EventSpanW-1:0] error_span_i,

    // Span arrival from ingest, the grain of the latest item leaving nsp_cluster, and the
    // running counts of the events that ingest's holders and nsp_cand's queues dropped
    input span_report_t              span_report_i,
    input logic         [GrainW-1:0] retire_grain_i,
    input logic         [      31:0] event_lost_i,
    input logic         [      31:0] cand_event_lost_i,

    // Patrol scrub of the units' RAM groups
    output logic          [NumScrubGroups-1:0] scrub_req_o,
    input  scrub_answer_t [NumScrubGroups-1:0] scrub_answer_i,

    // Host ring
    output ring_config_t                  ring_config_o,
    input  logic         [RingIndexW-1:0] ring_write_index_i,
    input  logic                          ring_fault_i,
    output logic                          ring_clear_o,
    input  logic                          cand_overflow_i,

    // Fault limits
    output fault_limits_t fault_limits_o,

    // Interrupt
    output logic irq_o
);

  localparam int unsigned NumPlanRams = 4;
  localparam int unsigned NumMaskRams = 3;
  localparam int unsigned NumRams = NumPlanRams + NumMaskRams;

  // APB request path
  logic request_valid;
  logic request_write;
  logic [ApbAddrW-1:0] request_addr;
  logic [ApbDataW-1:0] request_wdata;
  logic [ApbDataW/8-1:0] request_strb;
  logic response_valid;
  logic [ApbDataW-1:0] response_rdata;
  logic response_error;

  // Shadow, commit and epochs
  config_t shadow_config;
  logic [15:0] shadow_frame_grains;
  logic [MaxBeams-1:0] shadow_enable;
  logic commit_request;
  logic commit_pending;
  logic commit_blocked;
  logic apply;
  logic shape_change;
  logic [EpochW-1:0] epoch;
  logic [EpochW-1:0] next_epoch;
  logic [1:0] plan_busy;
  logic [NumEpochs-1:0] epoch_busy;
  logic mask_ready;
  logic beam_ready;
  logic any_enabled;
  config_t configs[NumEpochs];
  logic [3:0] delay_log2;
  span_e span;
  logic [3:0] epoch_delay_log2[NumEpochs];
  span_e epoch_span[NumEpochs];

  // Windows
  logic plan_request;
  logic plan_write;
  logic plan_bank;
  logic [PlanIndexW-1:0] plan_index;
  logic [PlanWordW-1:0] plan_word;
  logic [ApbDataW-1:0] plan_wdata;
  logic plan_done;
  logic [ApbDataW-1:0] plan_rdata;
  logic plan_error;
  logic mask_request;
  logic mask_write;
  logic [MaskWordW-1:0] mask_word;
  logic [ApbDataW-1:0] mask_wdata;
  logic mask_done;
  logic [ApbDataW-1:0] mask_rdata;
  logic mask_error;
  logic beam_request;
  logic [BeamW-1:0] beam_select;
  logic beam_done;
  beam_state_e beam_state;
  logic [GrainW-1:0] beam_prime_start;
  beam_command_t beam_command;

  // Beam states and fault reactions
  logic [MaxBeams-1:0] beam_enabled;
  logic [MaxBeams-1:0] beam_quarantined;
  logic quarantine_valid;
  logic [BeamW-1:0] quarantine_beam;
  logic rejoin_valid;
  logic [BeamW-1:0] rejoin_beam;
  logic quarantine_entered;
  logic jump_event;
  logic jump_ready;
  logic jump_clear;
  logic jump_taken_q;
  logic fault_busy;
  logic fault_ready;
  logic fault_init_done;
  logic stall_valid;
  error_event_t stall_event;
  logic [EventSpanW-1:0] stall_span;
  // The flush timeout goes to ingest only
  /* verilator lint_off UNUSEDSIGNAL */
  fault_limits_t fault_limits;
  /* verilator lint_on UNUSEDSIGNAL */

  // Patrol scrub
  logic [NumScrubTargets-1:0] scrub_req;
  scrub_answer_t [NumScrubTargets-1:0] scrub_answer;
  logic [31:0] scrub_words;

  // Initialization
  logic plan_init_done;
  logic mask_init_done;
  logic log_init_done;
  logic init;
  logic init_busy;
  logic init_busy_next;
  logic init_finished;

  // Error port
  logic error_in_ready;
  logic error_event_valid;
  logic error_event_ready;
  error_event_t error_event;
  logic [EventSpanW-1:0] error_event_span;

  // Error log
  logic [NumRams-1:0] ram_error_valid;
  logic [NumRams-1:0] ram_error_uncorrectable;
  logic [NumRams-1:0] ram_error_scrub;
  logic [NumRams-1:0][DetailW-1:0] ram_error_detail;
  logic [NumRams-1:0][GrainW-1:0] ram_error_addr;
  logic log_valid;
  log_entry_t log_head;
  logic log_ready;
  logic error_take;
  logic [LogLevelW-1:0] log_level;
  logic [31:0] log_overflow_count;
  logic log_pop;
  logic log_overflow_clear;
  logic log_close;
  logic log_close_busy;
  logic [GrainW-1:0] log_retire_grain;
  logic log_overflow;
  logic [NumIrq-1:0] irq_raw;

  // Host ring
  logic ring_clear;
  logic ring_clear_q;

  nsp_ctrl_apb u_apb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .pready_o(pready_o),
      .prdata_o(prdata_o),
      .pslverr_o(pslverr_o),
      .request_valid_o(request_valid),
      .request_write_o(request_write),
      .request_addr_o(request_addr),
      .request_wdata_o(request_wdata),
      .request_strb_o(request_strb),
      .response_valid_i(response_valid),
      .response_rdata_i(response_rdata),
      .response_error_i(response_error)
  );

  nsp_ctrl_regs u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_valid_i(request_valid),
      .request_write_i(request_write),
      .request_addr_i(request_addr),
      .request_wdata_i(request_wdata),
      .request_strb_i(request_strb),
      .response_valid_o(response_valid),
      .response_rdata_o(response_rdata),
      .response_error_o(response_error),
      .shadow_config_o(shadow_config),
      .shadow_frame_grains_o(shadow_frame_grains),
      .shadow_enable_o(shadow_enable),
      .commit_request_o(commit_request),
      .commit_pending_i(commit_pending),
      .commit_blocked_i(commit_blocked),
      .epoch_i(epoch),
      .plan_busy_i(plan_busy),
      .epoch_busy_i(epoch_busy),
      .init_done_i(!init_busy),
      .plan_request_o(plan_request),
      .plan_write_o(plan_write),
      .plan_bank_o(plan_bank),
      .plan_index_o(plan_index),
      .plan_word_o(plan_word),
      .plan_wdata_o(plan_wdata),
      .plan_done_i(plan_done),
      .plan_rdata_i(plan_rdata),
      .plan_error_i(plan_error),
      .mask_request_o(mask_request),
      .mask_write_o(mask_write),
      .mask_word_o(mask_word),
      .mask_wdata_o(mask_wdata),
      .mask_done_i(mask_done),
      .mask_rdata_i(mask_rdata),
      .mask_error_i(mask_error),
      .counter_read_o(counter_read_o),
      .counter_data_i(counter_data_i),
      .beam_request_o(beam_request),
      .beam_select_o(beam_select),
      .beam_done_i(beam_done),
      .beam_state_i(beam_state),
      .beam_prime_start_i(beam_prime_start),
      .beam_command_o(beam_command),
      .log_valid_i(log_valid),
      .log_head_i(log_head),
      .log_level_i(log_level),
      .log_overflow_i(log_overflow_count),
      .log_pop_o(log_pop),
      .log_overflow_clear_o(log_overflow_clear),
      .log_close_o(log_close),
      .log_close_busy_i(log_close_busy),
      .ring_config_o(ring_config_o),
      .ring_write_index_i(ring_write_index_i),
      .ring_fault_i(ring_fault_i),
      .ring_clear_o(ring_clear),
      .fault_limits_o(fault_limits),
      .fault_limits_port_o(fault_limits_o),
      .scrub_words_i(scrub_words),
      .irq_raw_i(irq_raw),
      .irq_o(irq_o)
  );

  nsp_ctrl_epoch u_epoch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .shadow_config_i(shadow_config),
      .shadow_frame_grains_i(shadow_frame_grains),
      .commit_request_i(commit_request),
      .frame_tick_i(frame_tick_i),
      .mask_ready_i(mask_ready),
      .beam_ready_i(beam_ready),
      .any_enabled_i(any_enabled),
      .issue_i(issue_i),
      .retire_i(retire_i),
      .config_o(configs),
      .delay_log2_o(delay_log2),
      .span_o(span),
      .epoch_delay_log2_o(epoch_delay_log2),
      .epoch_span_o(epoch_span),
      .epoch_o(epoch),
      .frame_grains_o(frame_grains_o),
      .apply_o(apply),
      .shape_change_o(shape_change),
      .next_epoch_o(next_epoch),
      .commit_pending_o(commit_pending),
      .commit_blocked_o(commit_blocked),
      .plan_busy_o(plan_busy),
      .epoch_busy_o(epoch_busy)
  );

  assign config_o = configs;

  // Drive the epoch port from a copy of the epoch, because the epoch itself selects configuration
  // fields all over the unit. The copy is kept inverted so that synthesis does not merge the two.
  logic [EpochW-1:0] epoch_port_inverse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_port_inverse_q <= '1;
    end else if (apply) begin
      epoch_port_inverse_q <= ~next_epoch;
    end
  end

  assign epoch_o = ~epoch_port_inverse_q;

  nsp_ctrl_beam u_beam (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apply_i(apply),
      .shape_change_i(shape_change),
      .shadow_enable_i(shadow_enable),
      .shadow_beams_log2_i(shadow_config.beams_log2),
      .delay_log2_i(delay_log2),
      .grain_i(grain_i),
      .ready_o(beam_ready),
      .any_enabled_o(any_enabled),
      .jump_valid_i(jump_event && error_take),
      .jump_grain_i(error_event.grain),
      .jump_ready_o(jump_ready),
      .quarantine_valid_i(quarantine_valid),
      .quarantine_beam_i(quarantine_beam),
      .rejoin_valid_i(rejoin_valid),
      .rejoin_beam_i(rejoin_beam),
      .enabled_o(beam_enabled),
      .quarantined_o(beam_quarantined),
      .entered_o(quarantine_entered),
      .query_i(beam_query_i),
      .reply_o(beam_reply_o),
      .host_request_i(beam_request),
      .host_beam_i(beam_select),
      .host_done_o(beam_done),
      .host_state_o(beam_state),
      .host_prime_start_o(beam_prime_start)
  );

  nsp_ctrl_plan u_plan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init),
      .init_done_o(plan_init_done),
      .read_i(plan_read_i),
      .read_valid_o(plan_valid_o),
      .read_data_o(plan_data_o),
      .read_poison_o(plan_poison_o),
      .host_request_i(plan_request),
      .host_write_i(plan_write),
      .host_bank_i(plan_bank),
      .host_index_i(plan_index),
      .host_word_i(plan_word),
      .host_wdata_i(plan_wdata),
      .host_done_o(plan_done),
      .host_rdata_o(plan_rdata),
      .host_error_o(plan_error),
      .error_valid_o(ram_error_valid[NumPlanRams-1:0]),
      .error_uncorrectable_o(ram_error_uncorrectable[NumPlanRams-1:0]),
      .error_detail_o(ram_error_detail[NumPlanRams-1:0]),
      .error_addr_o(ram_error_addr[NumPlanRams-1:0]),
      .error_scrub_o(ram_error_scrub[NumPlanRams-1:0]),
      .scrub_req_i(scrub_req[ScrubTargetPlan]),
      .scrub_answer_o(scrub_answer[ScrubTargetPlan])
  );

  nsp_ctrl_mask u_mask (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init),
      .init_done_o(mask_init_done),
      .epoch_i(epoch),
      .next_epoch_i(next_epoch),
      .epoch_busy_i(epoch_busy),
      .commit_pending_i(commit_pending),
      .apply_i(apply),
      .ready_o(mask_ready),
      .read_i(mask_read_i),
      .read_valid_o(mask_valid_o),
      .read_data_o(mask_data_o),
      .host_request_i(mask_request),
      .host_write_i(mask_write),
      .host_word_i(mask_word),
      .host_wdata_i(mask_wdata),
      .host_done_o(mask_done),
      .host_rdata_o(mask_rdata),
      .host_error_o(mask_error),
      .error_valid_o(ram_error_valid[NumRams-1:NumPlanRams]),
      .error_uncorrectable_o(ram_error_uncorrectable[NumRams-1:NumPlanRams]),
      .error_detail_o(ram_error_detail[NumRams-1:NumPlanRams]),
      .error_addr_o(ram_error_addr[NumRams-1:NumPlanRams]),
      .error_scrub_o(ram_error_scrub[NumRams-1:NumPlanRams]),
      .scrub_req_i(scrub_req[ScrubTargetMask]),
      .scrub_answer_o(scrub_answer[ScrubTargetMask])
  );

  nsp_ctrl_init #(
      .NumSources(5)
  ) u_init (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_o(init),
      .done_i({log_init_done, init_done_i, fault_init_done, mask_init_done, plan_init_done}),
      .busy_o(init_busy),
      .finished_o(init_finished),
      .init_port_o(init_o),
      .busy_port_o(init_busy_o),
      .busy_next_o(init_busy_next)
  );

  // Pass unit events straight through while the skid buffer is empty, and hold them there
  // otherwise. The internal ready depends on the event's own kind and on the fault unit's inputs,
  // which would leave the sending unit no time. An event that nothing holds up keeps its cycle,
  // because the log's retired grain and the fault unit's frame count are timed against it.
  logic error_in_valid;
  logic error_held_valid;
  error_event_t error_held;
  logic [EventSpanW-1:0] error_held_span;
  logic error_skid_next;
  logic error_ready_q;

  assign error_in_valid = error_valid_i && !init_busy;

  nsp_skid_buffer #(
      .Width($bits(error_event_t) + EventSpanW)
  ) u_error_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(error_in_valid && (error_held_valid || !error_event_ready)),
      .in_ready_o(error_in_ready),
      .in_data_i({error_i, error_span_i}),
      .out_valid_o(error_held_valid),
      .out_ready_i(error_event_ready),
      .out_data_o({error_held, error_held_span})
  );

  assign error_event_valid = error_held_valid || error_in_valid;
  assign error_event = error_held_valid ? error_held : error_i;
  assign error_event_span = error_held_valid ? error_held_span : error_span_i;

  // Form the port's ready a cycle ahead from the skid register's next fill and the init
  // sequencer's next state, so that error_ready_o leaves from a register
  assign error_skid_next = error_held_valid && !error_event_ready
      && (!error_in_ready || error_in_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_ready_q <= 1'b0;
    end else begin
      error_ready_q <= !error_skid_next && !init_busy_next;
    end
  end

  assign error_ready_o = error_ready_q;

  // Take an event after initialization when the log, the fault pipeline and, for a confirmed
  // jump, the prime walk can all take it. Ingest sends a confirmed jump only after the spans and
  // frame boundaries that it releases. The jump also waits until the fault pipeline is empty, so
  // it primes the beams that are searching once every earlier reaction has landed.
  assign jump_event = error_event.kind == ErrSeqJump && error_event.detail[0];
  assign jump_clear = jump_ready && !fault_busy;
  assign error_event_ready = !init_busy && log_ready && fault_ready && (!jump_event || jump_clear);
  assign error_take = error_event_valid && error_event_ready;

  // Tell ingest that the beams are primed, so that it looks up the new head after the re-prime
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_taken_q <= 1'b0;
    end else begin
      jump_taken_q <= jump_event && error_take;
    end
  end

  assign jump_taken_o = jump_taken_q;

  nsp_ctrl_fault u_fault (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init),
      .init_done_o(fault_init_done),
      .stall_grains_i(fault_limits.stall_grains),
      .quar_grains_i(fault_limits.quar_grains),
      .err_limit_i(fault_limits.err_limit),
      .span_i(span),
      .frame_tick_i(frame_tick_i),
      .report_i(span_report_i),
      .query_i(beam_query_i),
      .command_i(beam_command),
      .event_valid_i(error_event_valid && !init_busy && log_ready && (!jump_event || jump_clear)),
      .event_ready_o(fault_ready),
      .event_i(error_event),
      .enabled_i(beam_enabled),
      .quarantined_i(beam_quarantined),
      .quarantine_valid_o(quarantine_valid),
      .quarantine_beam_o(quarantine_beam),
      .rejoin_valid_o(rejoin_valid),
      .rejoin_beam_o(rejoin_beam),
      .busy_o(fault_busy),
      .stall_valid_o(stall_valid),
      .stall_event_o(stall_event),
      .stall_span_o(stall_span)
  );

  // Register the ring clear, whose register decode ends late in the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_clear_q <= 1'b0;
    end else begin
      ring_clear_q <= ring_clear;
    end
  end

  assign ring_clear_o = ring_clear_q;

  // Derive the log's retired grain
  nsp_ctrl_retire u_retire (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .retire_i(retire_i),
      .item_grain_i(retire_grain_i),
      .span_i(epoch_span),
      .epoch_busy_i(epoch_busy),
      .pending_i(pending_i),
      .pending_grain_i(pending_grain_i),
      .grain_i(grain_i),
      .retire_grain_o(log_retire_grain)
  );

  // Find the largest base sweep of the live epochs, which bounds the reach of far history. Each
  // sweep is taken as a thermometer code, so the busy flags, which come late from issue_i, pass
  // only an AND and an OR ahead of the encode.
  logic [15:1] far_reach;
  logic [ 3:0] far_delay_log2;
  logic [ 3:0] far_delay_log2_q;

  always_comb begin
    for (int k = 1; k < 16; k++) begin
      far_reach[k] = delay_log2 >= 4'(k);
      for (int e = 0; e < NumEpochs; e++) begin
        far_reach[k] = far_reach[k] || (epoch_busy[e] && epoch_delay_log2[e] >= 4'(k));
      end
    end
  end

  always_comb begin
    far_delay_log2 = '0;
    for (int k = 1; k < 16; k++) begin
      if (far_reach[k]) begin
        far_delay_log2 = 4'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_delay_log2_q <= '0;
    end else begin
      far_delay_log2_q <= far_delay_log2;
    end
  end

  nsp_ctrl_log #(
      .NumRams(NumRams)
  ) u_log (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .grain_i(grain_i),
      .init_i(init),
      .init_done_o(log_init_done),
      .scrub_req_i(scrub_req[ScrubTargetLog]),
      .scrub_answer_o(scrub_answer[ScrubTargetLog]),
      .span_max_i(fault_limits.log_span_max),
      .far_delay_log2_i(far_delay_log2_q),
      .retire_grain_i(log_retire_grain),
      .close_all_i(log_close),
      .close_busy_o(log_close_busy),
      .event_lost_i(event_lost_i),
      .cand_event_lost_i(cand_event_lost_i),
      .ready_o(log_ready),
      .error_valid_i(error_take),
      .error_i(error_event),
      .error_span_i(error_event_span),
      .ram_error_valid_i(ram_error_valid),
      .ram_error_uncorrectable_i(ram_error_uncorrectable),
      .ram_error_scrub_i(ram_error_scrub),
      .ram_error_detail_i(ram_error_detail),
      .ram_error_addr_i(ram_error_addr),
      .stall_valid_i(stall_valid),
      .stall_event_i(stall_event),
      .stall_span_i(stall_span),
      .head_valid_o(log_valid),
      .head_o(log_head),
      .level_o(log_level),
      .pop_i(log_pop),
      .overflow_count_o(log_overflow_count),
      .overflow_clear_i(log_overflow_clear),
      .overflow_o(log_overflow)
  );

  // Scrub one word every SCRUB_INTERVAL cycles once initialization is done
  nsp_ctrl_scrub u_scrub (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(!init_busy),
      .interval_i(fault_limits.scrub_interval),
      .req_o(scrub_req),
      .answer_i(scrub_answer),
      .words_o(scrub_words)
  );

  assign scrub_req_o = scrub_req[NumScrubGroups-1:0];
  assign scrub_answer[NumScrubGroups-1:0] = scrub_answer_i;

  // Collect interrupt sources
  always_comb begin
    irq_raw = '0;
    irq_raw[IrqLogNotEmpty] = log_valid;
    irq_raw[IrqLogOverflow] = log_overflow;
    irq_raw[IrqRingFault] = ring_fault_i;
    irq_raw[IrqQuarantine] = quarantine_entered;
    irq_raw[IrqCandOverflow] = cand_overflow_i;
    irq_raw[IrqInitDone] = init_finished;
    irq_raw[IrqCommitDone] = apply;
  end

  // Unit-level checks
  `NSP_ASSERT(NoIssueDuringInit, init_busy |-> !issue_i.valid)
  `NSP_ASSERT(NoEngineReadDuringInit, init_busy |-> !plan_read_i.valid && !mask_read_i.valid)
  `NSP_ASSERT(ApplyOnlyWhenPending, apply |-> commit_pending)
  `NSP_ASSERT(
      JumpAfterReactions,
      jump_event && error_take |-> !fault_busy && !span_report_i.valid && !apply && beam_ready)
  `NSP_ASSERT(EpochPortFollows, epoch_o == epoch)
  `NSP_ASSERT(ErrorHeldUntilReady, error_valid_i && !error_ready_o |=> error_valid_i && $stable
                                   (error_i))
  `NSP_ASSERT(NoErrorTakenDuringInit, init_busy |-> !error_ready_o)
  `NSP_ASSERT(ErrorReadyFollows, error_ready_o == (error_in_ready && !init_busy))
  `NSP_ASSERT_KNOWN(IrqKnown, irq_o)
  `NSP_ASSERT_KNOWN(InitBusyKnown, init_busy_o)

endmodule
