// Far transform engine

`include "nsp_assert.svh"

module nsp_fdmt_far
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  config_t             [   NumEpochs-1:0] config_i,
    input  logic                                   init_i,
    output logic                                   init_done_o,
    // Rows from the near engine
    input  logic                                   in_valid_i,
    output logic                                   in_ready_o,
    input  row_beat_t                              in_data_i,
    // Rows to the boxcar
    output logic                                   out_valid_o,
    input  logic                                   out_ready_i,
    output row_beat_t                              out_data_o,
    // Plan entries
    output plan_read_t                             plan_read_o,
    input  logic                                   plan_ready_i,
    input  plan_entry_t                            plan_data_i,
    // Memory client
    output logic                                   req_valid_o,
    input  logic                                   req_ready_i,
    output mem_request_t                           req_o,
    output logic                                   write_valid_o,
    input  logic                                   write_ready_i,
    output mem_write_t                             write_o,
    input  logic                                   read_valid_i,
    output logic                                   read_ready_o,
    input  mem_read_t                              read_i,
    input  logic                                   response_valid_i,
    input  mem_write_response_t                    response_i,
    // Items that the boxcar has retired
    input  logic                [RetireCountW-1:0] boxcar_retired_i,
    // Counters
    input  counter_read_t                          counter_read_i,
    output logic                [            31:0] counter_data_o,
    // Error events
    output logic                                   error_valid_o,
    input  logic                                   error_ready_i,
    output error_event_t                           error_o,
    output logic                [  EventSpanW-1:0] error_span_o,

    // Patrol scrub of the stage buffers
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o
);

  localparam int unsigned RegionStepW = BeamW > 1 ? $clog2(BeamW) : 1;

  typedef enum logic [2:0] {
    StateIdle,
    StateConfig,
    StateRegion,
    StatePass,
    StateInput,
    StateDrain,
    StateFinish
  } state_e;

  typedef enum logic [2:0] {
    MergeWait,
    MergeDerive,
    MergeNext,
    MergeTarget,
    MergePush,
    MergeDone
  } merge_state_e;

  state_e state_q;
  merge_state_e merge_state_q;
  item_header_t header_q;
  logic [3:0] channels_log2_q;
  logic plan_bank_q;
  logic [FarShiftW-1:0] far_shift_q;
  logic [AxiAddrW-1:0] beam_stride_q;
  logic [3:0] stages_q;
  logic [StageW-1:0] stage_q;
  logic [SubbandW-1:0] subband_q;
  logic [RegionStepW-1:0] region_step_q;
  logic [BeatAddrW-1:0] region_q;
  logic [BeatAddrW-1:0] stride_q;
  logic [PlanIndexW-1:0] block_q;
  logic first_row_q;
  logic out_room;
  logic input_buffer_q;
  logic input_done_q;
  logic item_q;
  logic item_first_q;
  logic header_pending;
  logic draining;
  logic header_take;
  logic merge_start;
  logic [BeamW-1:0] issue_beam;
  logic [GrainW-1:0] issue_grain;
  logic issue_item;
  logic [EventSpanW-1:0] issue_span;

  // Stage buffers

  logic [Buffers-1:0][Banks-1:0] ram_req;
  logic [Buffers-1:0][Banks-1:0] ram_write;
  logic [Buffers-1:0][Banks-1:0][BufferAddrW-1:0] ram_addr;
  row_word_t [Buffers-1:0][Banks-1:0] ram_wdata;
  logic [Buffers-1:0][Banks-1:0] ram_rvalid;
  row_word_t [Buffers-1:0][Banks-1:0] ram_rdata;
  logic [Buffers-1:0][Banks-1:0] ram_rpoison;
  logic error_hold;
  logic buffers_init_done;
  logic buffer_error_valid;
  logic buffer_error_ready;
  error_event_t buffer_error;
  logic [EventSpanW-1:0] buffer_error_span;

  nsp_fdmt_far_buffers u_buffers (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (init_i),
      .init_done_o   (buffers_init_done),
      .req_i         (ram_req),
      .write_i       (ram_write),
      .addr_i        (ram_addr),
      .wdata_i       (ram_wdata),
      .rvalid_o      (ram_rvalid),
      .rdata_o       (ram_rdata),
      .rpoison_o     (ram_rpoison),
      .scrub_req_i   (scrub_req_i),
      .scrub_answer_o(scrub_answer_o),
      .beam_i        (issue_beam),
      .grain_i       (issue_grain),
      .item_i        (issue_item),
      .span_i        (issue_span),
      .hold_o        (error_hold),
      .error_valid_o (buffer_error_valid),
      .error_ready_i (buffer_error_ready),
      .error_o       (buffer_error),
      .error_span_o  (buffer_error_span)
  );

  // Plan entries and their derived rows

  logic [ChannelW:0] channels;
  logic input_plan_request;
  logic merge_plan_request;
  logic [PlanIndexW-1:0] input_plan_index;
  logic [PlanIndexW-1:0] merge_plan_index;
  logic input_plan_grant;
  logic merge_plan_grant;
  logic plan_free;
  plan_read_t plan_read_q;
  logic plan_input_q;
  logic input_derive_run;
  logic input_derive_done;
  logic [BeatAddrW-1:0] input_entry_base;
  logic [DepthShiftW-1:0] input_entry_depth_shift;
  logic [RowW-1:0] input_high_max;
  logic merge_derive_run;
  logic derive_target;
  logic [StageW-1:0] merge_entry_stage;
  logic [SubbandW-1:0] merge_entry_subband;
  logic derive_done;
  logic [RatioW-1:0] entry_ratio;
  logic [BeatAddrW-1:0] entry_base;
  logic [DepthShiftW-1:0] entry_depth_shift;
  logic [RowW-1:0] derive_low;
  logic [RowW-1:0] derive_max;
  logic [RowW-1:0] high_low;
  logic [RowW-1:0] high_max;
  logic [RatioW-1:0] unused_input_ratio;
  logic [RowW-1:0] unused_input_low;
  logic [RowW-1:0] unused_input_max;
  logic [RowW-1:0] unused_input_high_low;

  assign channels = (ChannelW + 1)'(1) << channels_log2_q;

  // Load the plan request register from one reader, the input's first because the input stalls
  // on its entries. The readers wait for a free register before they offer their next index, so
  // plan_read_o leaves the unit from flops.
  assign plan_free = !plan_read_q.valid || plan_ready_i;
  assign input_plan_grant = input_plan_request && plan_free;
  assign merge_plan_grant = merge_plan_request && plan_free && !input_plan_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_read_q  <= '0;
      plan_input_q <= 1'b0;
    end else if (input_plan_grant || merge_plan_grant) begin
      plan_read_q.valid <= 1'b1;
      plan_read_q.bank  <= plan_bank_q;
      plan_read_q.index <= input_plan_grant ? input_plan_index : merge_plan_index;
      plan_input_q      <= input_plan_grant;
    end else if (plan_ready_i) begin
      plan_read_q.valid <= 1'b0;
    end
  end

  // Drive the port's valid from a copy of the register's valid, whose own fanout reaches both
  // readers' grants
  logic plan_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
    end else begin
      plan_valid_q <= input_plan_grant || merge_plan_grant || (plan_valid_q && !plan_ready_i);
    end
  end

  always_comb begin
    plan_read_o = plan_read_q;
    plan_read_o.valid = plan_valid_q;
  end

  // Read the first far stage's entry for the history of each input block pair, one pair ahead
  // of the input
  logic [SubbandW-1:0] pair_q;
  logic pairs_done_q;
  logic next_valid_q;
  history_target_t next_target_q;
  logic [RowW-1:0] next_high_max_q;
  logic [RowW-1:0] input_high_max_q;

  assign input_derive_run = state_q == StateInput && !next_valid_q && !pairs_done_q;

  nsp_fdmt_far_derive u_input_derive (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (input_derive_run),
      .level_i      (header_q.level),
      .channels_i   (channels),
      .stage_i      (StageW'(NearStages + 1)),
      .subband_i    (pair_q),
      .request_o    (input_plan_request),
      .index_o      (input_plan_index),
      .grant_i      (input_plan_grant),
      .plan_ready_i (plan_ready_i && plan_read_q.valid && plan_input_q),
      .plan_data_i  (plan_data_i),
      .done_o       (input_derive_done),
      .ratio_o      (unused_input_ratio),
      .base_o       (input_entry_base),
      .depth_shift_o(input_entry_depth_shift),
      .low_row_o    (unused_input_low),
      .max_row_o    (unused_input_max),
      .high_low_o   (unused_input_high_low),
      .high_max_o   (input_high_max)
  );

  // Read each merge's entry, then the entry of the merge that its rows feed
  assign merge_derive_run = merge_state_q == MergeDerive || merge_state_q == MergeTarget;
  assign derive_target = merge_state_q == MergeTarget;
  assign merge_entry_stage = derive_target ? stage_q + 1'b1 : stage_q;
  assign merge_entry_subband = derive_target ? subband_q >> 1 : subband_q;

  nsp_fdmt_far_derive u_merge_derive (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (merge_derive_run),
      .level_i      (header_q.level),
      .channels_i   (channels),
      .stage_i      (merge_entry_stage),
      .subband_i    (merge_entry_subband),
      .request_o    (merge_plan_request),
      .index_o      (merge_plan_index),
      .grant_i      (merge_plan_grant),
      .plan_ready_i (plan_ready_i && plan_read_q.valid && !plan_input_q),
      .plan_data_i  (plan_data_i),
      .done_o       (derive_done),
      .ratio_o      (entry_ratio),
      .base_o       (entry_base),
      .depth_shift_o(entry_depth_shift),
      .low_row_o    (derive_low),
      .max_row_o    (derive_max),
      .high_low_o   (high_low),
      .high_max_o   (high_max)
  );

  // History writes, barrier marks and request port

  history_target_t input_target_q;
  history_target_t merge_target_q;
  history_target_t history_target;
  logic history_valid;
  logic history_ready;
  row_word_t history_row;
  logic history_last;
  logic history_idle;
  logic pair_valid;
  logic pair_ready;
  logic [MarkW-1:0] item_mark;
  logic [MarkW-1:0] written;
  logic [MarkW-1:0] answered;
  logic merge_req_valid;
  logic merge_req_ready;
  mem_request_t merge_req;

  nsp_fdmt_far_port u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .header_i        (header_q),
      .finish_i        (state_q == StateFinish),
      .target_i        (history_target),
      .row_valid_i     (pair_valid),
      .row_ready_o     (pair_ready),
      .row_i           (history_row),
      .row_last_i      (history_last),
      .idle_o          (history_idle),
      .item_mark_o     (item_mark),
      .written_o       (written),
      .answered_o      (answered),
      .read_valid_i    (merge_req_valid),
      .read_ready_o    (merge_req_ready),
      .read_i          (merge_req),
      .req_valid_o     (req_valid_o),
      .req_ready_i     (req_ready_i),
      .req_o           (req_o),
      .write_valid_o   (write_valid_o),
      .write_ready_i   (write_ready_i),
      .write_o         (write_o),
      .response_valid_i(response_valid_i),
      .response_i      (response_i)
  );

  // Level-2 pair buffer

  logic pair_init_done;
  logic pair_attach;
  previous_t pair_previous;
  logic pair_error_valid;
  logic pair_error_ready;
  error_event_t pair_error;
  logic [EventSpanW-1:0] pair_error_span;
  logic [3:0] beams_log2_q;
  logic [3:0] delay_log2_q;

  nsp_fdmt_far_pair u_pair (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_i),
      .init_done_o    (pair_init_done),
      .start_i        (merge_start),
      .finish_i       (state_q == StateFinish),
      .header_i       (header_q),
      .channels_log2_i(channels_log2_q),
      .beams_log2_i   (beams_log2_q),
      .delay_log2_i   (delay_log2_q),
      .row_valid_i    (history_valid),
      .row_ready_o    (history_ready),
      .row_i          (history_row),
      .attach_o       (pair_attach),
      .previous_o     (pair_previous),
      .out_valid_o    (pair_valid),
      .out_ready_i    (pair_ready),
      .error_valid_o  (pair_error_valid),
      .error_ready_i  (pair_error_ready),
      .error_o        (pair_error),
      .error_span_o   (pair_error_span)
  );

  // Register the end of initialization, because the done flags of every RAM otherwise reach
  // init_done_o and in_ready_o through one wide AND. The flag rises a cycle after the last walk
  // finishes and falls in the cycle after init_i, as the walks do.
  logic init_done_d;
  logic init_done_q;

  assign init_done_d = !init_i && buffers_init_done && pair_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_d;
    end
  end

  assign init_done_o = init_done_q;

  // Merge the event streams into an output register. The stage buffers' event leaves their
  // queue through a bank and scrub select, so the register keeps that logic off the output.
  logic event_take;
  logic event_pair;
  logic event_valid_q;
  error_event_t event_q;
  logic [EventSpanW-1:0] event_span_q;

  assign event_take = !event_valid_q || error_ready_i;
  assign event_pair = !buffer_error_valid;
  assign buffer_error_ready = event_take && !event_pair;
  assign pair_error_ready = event_take && event_pair;
  assign error_o = event_q;
  assign error_span_o = event_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else if (event_take) begin
      event_valid_q <= buffer_error_valid || pair_error_valid;
    end
  end

  // Drive error_valid_o from a copy of the valid flag, because event_valid_q also enables every
  // bit of the event register and its fanout would sit between the flop and the port. The copy
  // holds on its own flag, so synthesis keeps both.
  logic error_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
    end else if (!error_valid_q || error_ready_i) begin
      error_valid_q <= buffer_error_valid || pair_error_valid;
    end
  end

  assign error_valid_o = error_valid_q;

  always_ff @(posedge clk_i) begin
    if (event_take) begin
      event_q <= event_pair ? pair_error : buffer_error;
      event_span_q <= event_pair ? pair_error_span : buffer_error_span;
    end
  end

  // Merge unit

  merge_t merge;
  logic merge_valid;
  logic merge_ready;
  logic merge_idle;
  logic merge_ram_source;
  logic merge_arrive_source;
  logic merge_ram_req;
  logic [BufferAddrW-1:0] merge_high_addr;
  logic [BufferAddrW-1:0] merge_low_addr;
  logic merge_out_valid;
  logic merge_out_ready;
  row_result_t merge_out;
  logic source_q;
  logic final_stage;
  logic last_subband;
  logic [BufferAddrW-1:0] high_base_q;
  logic [BufferAddrW-1:0] low_base_q;
  logic [RowW-1:0] merge_high_rows_q;
  logic [RowW-1:0] merge_low_rows_q;
  logic [RowW-1:0] saved_low_q;
  logic [RowW-1:0] saved_max_q;
  logic [RowW-1:0] saved_high_low_q;
  logic [BeatAddrW-1:0] saved_base_q;
  logic [DepthShiftW-1:0] saved_depth_shift_q;
  logic [RatioW-1:0] saved_ratio_q;

  assign final_stage  = stage_q == StageW'(stages_q);
  assign last_subband = subband_q == SubbandW'((channels >> stage_q) - 1'b1);

  always_comb begin
    merge.item = item_q;
    merge.item_first = item_first_q;
    merge.beam = header_q.beam;
    merge.barrier_mark = item_mark;
    merge.level = header_q.level;
    merge.grain = header_q.grain;
    merge.epoch = header_q.epoch;
    merge.prime_start = header_q.prime_start;
    merge.ratio = saved_ratio_q;
    merge.low_row = saved_low_q;
    merge.max_row = saved_max_q;
    merge.later_stages = StageW'(stages_q) - StageW'(NearStages + 1);
    merge.reach = reach_span(header_q.level, delay_log2_q);
    merge.high_low_row = saved_high_low_q;
    merge.low_low_row = saved_low_q - saved_high_low_q;
    merge.high_base = high_base_q;
    merge.low_base = low_base_q;
    merge.history_base = saved_base_q;
    merge.depth_shift = saved_depth_shift_q;
    merge.source = source_q;
    merge.stage_first = subband_q == '0;
    merge.shift = far_shift_q[5'(header_q.level)*8+5'(stage_q-StageW'(NearStages+1))];
  end

  nsp_fdmt_far_merge u_merge (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .merge_valid_i  (merge_valid),
      .merge_ready_o  (merge_ready),
      .merge_i        (merge),
      .written_i      (written),
      .answered_i     (answered),
      .input_done_i   (input_done_q),
      .hold_i         (error_hold),
      .idle_o         (merge_idle),
      .issue_beam_o   (issue_beam),
      .issue_grain_o  (issue_grain),
      .issue_item_o   (issue_item),
      .issue_span_o   (issue_span),
      .ram_req_o      (merge_ram_req),
      .high_addr_o    (merge_high_addr),
      .low_addr_o     (merge_low_addr),
      .ram_source_o   (merge_ram_source),
      .arrive_source_o(merge_arrive_source),
      .ram_valid_i    (ram_rvalid[merge_arrive_source][0]),
      .high_data_i    (ram_rdata[merge_arrive_source][0]),
      .high_poison_i  (ram_rpoison[merge_arrive_source][0]),
      .low_data_i     (ram_rdata[merge_arrive_source][1]),
      .low_poison_i   (ram_rpoison[merge_arrive_source][1]),
      .req_valid_o    (merge_req_valid),
      .req_ready_i    (merge_req_ready),
      .req_o          (merge_req),
      .read_valid_i   (read_valid_i),
      .read_ready_o   (read_ready_o),
      .read_i         (read_i),
      .out_valid_o    (merge_out_valid),
      .out_ready_i    (merge_out_ready),
      .out_o          (merge_out)
  );

  // Take input beats into a skid buffer, so that the block compare of the input starts at a flop
  logic in_valid;
  logic in_ready;
  logic in_skid_ready;
  logic in_skid_valid;
  row_beat_t in_data;

  assign in_skid_valid = in_valid_i && init_done_q;

  nsp_skid_buffer #(
      .Width($bits(row_beat_t))
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_skid_valid),
      .in_ready_o (in_skid_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_data)
  );

  // Register in_ready_o from the skid buffer's next state and the next end of initialization.
  // The skid flag also selects every bit of the buffer's output, and its fanout and the gate with
  // init_done_o would otherwise sit between the flop and the port. The skid register is free in
  // the next cycle when its output moves on or when it is free now and takes nothing.
  logic in_skid_free_d;
  logic in_ready_q;

  assign in_skid_free_d = in_ready || !in_valid || (in_skid_ready && !in_skid_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= in_skid_free_d && init_done_d;
    end
  end

  assign in_ready_o = in_ready_q;

  // Routes of the merges in flight

  logic in_take;
  logic new_block;
  logic even_block;
  logic merge_take;
  route_t route;
  logic route_room;
  logic route_valid;
  logic route_final_stage;
  logic route_last_subband;
  logic route_item;
  logic [BeamW-1:0] route_beam;
  logic stage_rows_routed;
  logic merge_push;
  logic final_hold;

  assign new_block = first_row_q || in_data.subband != block_q;
  assign even_block = !in_data.subband[0];

  assign route.target = merge_target_q;
  assign route.item = item_q;
  assign route.beam = header_q.beam;
  assign route.source = source_q;
  assign route.bank = subband_q[0];
  assign route.final_stage = final_stage;
  assign route.last_subband = last_subband;

  nsp_fdmt_far_route u_route (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (state_q == StateRegion),
      .input_phase_i      (state_q == StateInput),
      .input_buffer_i     (input_buffer_q),
      .in_valid_i         (in_valid),
      .in_take_i          (in_take),
      .in_data_i          (in_data),
      .new_block_i        (new_block),
      .high_max_i         (input_high_max_q),
      .input_target_i     (input_target_q),
      .route_valid_i      (merge_push),
      .route_ready_o      (route_room),
      .route_i            (route),
      .busy_o             (route_valid),
      .stage_rows_routed_o(stage_rows_routed),
      .final_hold_i       (final_hold),
      .merge_ram_req_i    (merge_ram_req),
      .merge_ram_source_i (merge_ram_source),
      .merge_high_addr_i  (merge_high_addr),
      .merge_low_addr_i   (merge_low_addr),
      .merge_out_valid_i  (merge_out_valid),
      .merge_out_ready_o  (merge_out_ready),
      .merge_out_i        (merge_out),
      .merge_take_o       (merge_take),
      .out_room_i         (out_room),
      .final_stage_o      (route_final_stage),
      .last_subband_o     (route_last_subband),
      .item_o             (route_item),
      .beam_o             (route_beam),
      .history_target_o   (history_target),
      .history_valid_o    (history_valid),
      .history_ready_i    (history_ready),
      .history_row_o      (history_row),
      .history_last_o     (history_last),
      .attach_i           (pair_attach),
      .previous_i         (pair_previous),
      .ram_req_o          (ram_req),
      .ram_write_o        (ram_write),
      .ram_addr_o         (ram_addr),
      .ram_wdata_o        (ram_wdata)
  );

  // Input sequencer

  // Accept input beats. Each state forms its own take, so that the output queue's header and
  // pass-through takes do not wait for the input's block compare.
  logic idle_ready;
  logic pass_take;
  logic drain_hold;

  assign idle_ready = init_done_q && !header_pending && !drain_hold
      && (draining ? in_data.is_header && !in_data.last : out_room);

  always_comb begin
    in_ready = 1'b0;
    unique case (state_q)
      StateIdle: in_ready = idle_ready;
      StatePass: in_ready = out_room;
      StateInput: in_ready = !new_block && (block_q[0] || history_ready);
      default: in_ready = 1'b0;
    endcase
  end
  assign in_take = in_valid && in_ready;
  assign header_take = state_q == StateIdle && in_valid && idle_ready && in_data.is_header;
  assign pass_take = state_q == StatePass && in_valid && out_room;
  assign merge_start = state_q == StateRegion && 32'(region_step_q) == BeamW - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      stages_q <= '0;
      block_q <= '0;
      first_row_q <= 1'b0;
      region_step_q <= '0;
      input_buffer_q <= 1'b0;
      input_done_q <= 1'b1;
      input_target_q <= '0;
      input_high_max_q <= '0;
      item_q <= 1'b0;
      pair_q <= '0;
      pairs_done_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_target_q <= '0;
      next_high_max_q <= '0;
    end else begin
      if (header_take) begin
        item_q <= !item_q;
      end
      unique case (state_q)
        StateIdle: begin
          if (in_take && in_data.is_header && !in_data.last) begin
            state_q <= StateConfig;
          end
        end
        StateConfig: begin
          stages_q <= channels_log2_q;
          region_step_q <= '0;
          input_buffer_q <= !source_q;
          if (channels_log2_q != 4'(NearStages)) begin
            input_done_q <= 1'b0;
            state_q <= StateRegion;
          end else if (!header_pending) begin
            state_q <= StatePass;
          end
        end
        StateRegion: begin
          region_step_q <= region_step_q + 1'b1;
          if (merge_start) begin
            state_q <= StateInput;
            first_row_q <= 1'b1;
            input_target_q <= '0;
            pair_q <= '0;
            pairs_done_q <= 1'b0;
            next_valid_q <= 1'b0;
          end
        end
        StatePass: begin
          if (in_take && in_data.last) begin
            state_q <= StateIdle;
          end
        end
        StateInput: begin
          if (in_valid && new_block) begin
            if (!even_block || next_valid_q) begin
              block_q <= in_data.subband;
              first_row_q <= 1'b0;
              input_target_q.enable <= 1'b0;
              if (even_block) begin
                input_target_q <= next_target_q;
                input_high_max_q <= next_high_max_q;
                next_valid_q <= 1'b0;
              end
            end
          end else if (in_take && in_data.last) begin
            input_done_q <= 1'b1;
            state_q <= StateDrain;
          end

          // Keep the next pair's target ready
          if (input_derive_run && input_derive_done) begin
            next_target_q.enable <= 1'b1;
            next_target_q.beam <= header_q.beam;
            next_target_q.level <= header_q.level;
            next_target_q.grain <= header_q.grain;
            next_target_q.epoch <= header_q.epoch;
            next_target_q.base <= region_q + input_entry_base;
            next_target_q.depth_shift <= input_entry_depth_shift;
            next_high_max_q <= input_high_max;
            next_valid_q <= 1'b1;
            pair_q <= pair_q + 1'b1;
            pairs_done_q <= pair_q == SubbandW'((channels >> (NearStages + 1)) - 1'b1);
          end
        end
        StateDrain: begin
          if (merge_state_q == MergeDone && stage_rows_routed && history_idle) begin
            state_q <= StateFinish;
          end
        end
        StateFinish: state_q <= StateIdle;
        default: state_q <= StateIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_take) begin
      header_q <= in_data.header;
      channels_log2_q <= config_i[in_data.header.epoch].channels_log2;
      plan_bank_q <= config_i[in_data.header.epoch].plan_bank;
      far_shift_q <= config_i[in_data.header.epoch].far_shift;
      beam_stride_q <= config_i[in_data.header.epoch].beam_stride;
      beams_log2_q <= config_i[in_data.header.epoch].beams_log2;
      delay_log2_q <= config_i[in_data.header.epoch].delay_log2;
    end
    if (state_q == StateConfig) begin
      stride_q <= BeatAddrW'(beam_stride_q >> $clog2(BeatBytes));
      region_q <= '0;
    end
    if (state_q == StateRegion) begin
      if (header_q.beam[region_step_q]) begin
        region_q <= region_q + (stride_q << region_step_q);
      end
    end
  end

  // Layout barrier

  nsp_fdmt_far_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .config_i        (config_i),
      .header_valid_i  (state_q == StateIdle && in_valid && in_data.is_header),
      .header_epoch_i  (in_data.header.epoch),
      .header_last_i   (in_data.last),
      .header_take_i   (header_take),
      .busy_i          (draining),
      .written_i       (written),
      .answered_i      (answered),
      .boxcar_retired_i(boxcar_retired_i),
      .hold_o          (drain_hold)
  );

  // Merge sequencer, which runs ahead of the item's input so that its history reads go out early

  assign merge_valid = merge_state_q == MergePush && route_room;
  assign merge_push  = merge_valid && merge_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_state_q <= MergeWait;
      stage_q <= '0;
      subband_q <= '0;
      source_q <= 1'b1;
      item_first_q <= 1'b0;
      merge_target_q <= '0;
    end else begin
      unique case (merge_state_q)
        MergeWait: begin
          if (merge_start) begin
            stage_q <= StageW'(NearStages + 1);
            subband_q <= '0;
            source_q <= input_buffer_q;
            item_first_q <= 1'b1;
            merge_state_q <= MergeDerive;
          end
        end
        MergeDerive: begin
          if (derive_done) begin
            merge_target_q.enable <= 1'b0;
            merge_state_q <= MergeNext;
          end
        end
        MergeNext: begin
          if (!final_stage && !subband_q[0]) begin
            merge_state_q <= MergeTarget;
          end else begin
            merge_state_q <= MergePush;
          end
        end
        MergeTarget: begin
          if (derive_done) begin
            merge_target_q.enable <= 1'b1;
            merge_target_q.beam <= header_q.beam;
            merge_target_q.level <= header_q.level;
            merge_target_q.grain <= header_q.grain;
            merge_target_q.epoch <= header_q.epoch;
            merge_target_q.base <= region_q + entry_base;
            merge_target_q.depth_shift <= entry_depth_shift;
            merge_state_q <= MergePush;
          end
        end
        MergePush: begin
          if (merge_push) begin
            item_first_q <= 1'b0;
            if (!last_subband) begin
              subband_q <= subband_q + 1'b1;
              merge_state_q <= MergeDerive;
            end else if (!final_stage) begin
              stage_q <= stage_q + 1'b1;
              subband_q <= '0;
              source_q <= !source_q;
              merge_state_q <= MergeDerive;
            end else begin
              merge_state_q <= MergeDone;
            end
          end
        end
        MergeDone: begin
          if (state_q == StateFinish) begin
            merge_state_q <= MergeWait;
          end
        end
        default: merge_state_q <= MergeWait;
      endcase
    end
  end

  // Keep the merge's own geometry, because its target's entry replaces the derived fields
  always_ff @(posedge clk_i) begin
    if (merge_state_q == MergeDerive && derive_done) begin
      saved_low_q <= derive_low;
      saved_max_q <= derive_max;
      saved_high_low_q <= high_low;
      saved_base_q <= region_q + entry_base;
      saved_depth_shift_q <= entry_depth_shift;
      saved_ratio_q <= entry_ratio;
      merge_high_rows_q <= high_max - high_low + 1'b1;
      merge_low_rows_q <= (derive_max - high_max) - (derive_low - high_low) + 1'b1;
    end
  end

  // Advance the merge bases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_base_q <= '0;
      low_base_q  <= '0;
    end else if (merge_start || (merge_push && last_subband)) begin
      high_base_q <= '0;
      low_base_q  <= '0;
    end else if (merge_push) begin
      high_base_q <= high_base_q + BufferAddrW'(merge_high_rows_q);
      low_base_q  <= low_base_q + BufferAddrW'(merge_low_rows_q);
    end
  end

  assign draining = !merge_idle || route_valid;

  // Output queue and saturation counters

  nsp_fdmt_far_output u_output (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .header_i        (header_q),
      .header_take_i   (header_take),
      .header_item_i   (!item_q),
      .rows_in_flight_i(draining),
      .header_pending_o(header_pending),
      .route_busy_i    (route_valid),
      .route_item_i    (route_item),
      .route_beam_i    (route_beam),
      .final_hold_o    (final_hold),
      .pass_take_i     (pass_take),
      .in_data_i       (in_data),
      .merge_take_i    (merge_take),
      .merge_out_i     (merge_out),
      .final_stage_i   (route_final_stage),
      .last_subband_i  (route_last_subband),
      .out_room_o      (out_room),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .out_data_o      (out_data_o),
      .counter_read_i  (counter_read_i),
      .counter_data_o  (counter_data_o)
  );

  `NSP_ASSERT(InputHeld, in_valid_i && !in_ready_o |=> in_valid_i)
  `NSP_ASSERT(PlanHeld, plan_read_o.valid && !plan_ready_i |=> $stable(plan_read_o))
  `NSP_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `NSP_ASSERT(WriteHeld, write_valid_o && !write_ready_i |=> write_valid_o && $stable(write_o))
  `NSP_ASSERT(ErrorHeld, error_valid_o && !error_ready_i |=> error_valid_o && $stable(error_o))
  `NSP_ASSERT(NoInputBeforeInit, in_ready_o |-> init_done_o)
  `NSP_ASSERT(InitDoneAfterWalks, init_done_o |-> buffers_init_done && pair_init_done)
  `NSP_ASSERT(ReadyMatchesSkid, in_ready_o == (in_skid_ready && init_done_o))
  `NSP_ASSERT(ErrorValidMatchesEvent, error_valid_o == event_valid_q)
  `NSP_ASSERT(PlanValidMatchesRegister, plan_read_o.valid == plan_read_q.valid)
  `NSP_ASSERT(MergeHeld, merge_valid && !merge_ready |=> merge_valid && $stable(merge))
  `NSP_ASSERT(MergesOnlyOfTheInputItem, merge_push |-> state_q inside {StateInput, StateDrain})
  `NSP_ASSERT(FinishAfterEveryMerge, state_q == StateFinish |-> merge_state_q == MergeDone)
  `NSP_ASSERT(TargetForEveryPair,
              state_q == StateInput && in_take && !in_data.subband[0] |-> input_target_q.enable)
  `NSP_ASSERT_KNOWN(OutputValidKnown, out_valid_o)
  `NSP_ASSERT_KNOWN(RequestValidKnown, req_valid_o)


  // Take items of every level
  `NSP_COVER(CoverLevel0, header_take && in_data.header.level == 2'd0)
  `NSP_COVER(CoverLevel1, header_take && in_data.header.level == 2'd1)
  `NSP_COVER(CoverLevel2, header_take && in_data.header.level == 2'd2)

endmodule
