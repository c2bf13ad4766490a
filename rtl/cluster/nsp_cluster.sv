// Friends-of-friends clustering

`include "nsp_assert.svh"

module nsp_cluster
  import nsp_pkg::*;
  import nsp_cluster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Table initialization
    input  logic init_i,
    output logic init_done_o,

    // Configuration of the epoch of the header at hit_i
    input config_t config_i,

    // Hits from the boxcar
    input  logic      hit_valid_i,
    output logic      hit_ready_o,
    input  hit_beat_t hit_i,

    // Candidates, and trigger and progress events
    output logic           cand_valid_o,
    input  logic           cand_ready_i,
    output candidate_t     cand_o,
    output logic           trigger_valid_o,
    input  logic           trigger_ready_i,
    output trigger_event_t trigger_o,

    // Item retirement
    output epoch_pulse_t              retire_o,
    output logic         [GrainW-1:0] retire_grain_o,

    // Patrol scrub
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o,

    // Error events
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o
);

  localparam int unsigned CandDepth = 4;
  localparam int unsigned TriggerDepth = 4;
  localparam int unsigned ErrorDepth = 8;
  localparam int unsigned CandW = $bits(candidate_t);
  localparam int unsigned TriggerEventW = $bits(trigger_event_t);
  localparam int unsigned ErrorW = $bits(error_event_t);

  // A table read reports at most one error event, four cycles after it is issued, so reads and
  // scrubs wait while the error queue could not take the reports of every read in flight.
  localparam int unsigned ErrorReserve = 5;

  logic init_done;
  logic init_done_q;
  logic convert_valid;
  logic hit_skid_ready;
  logic hit_skid_ready_next;
  logic hit_ready_q;
  logic hit_valid;
  logic hit_ready;
  hit_beat_t hit;
  settings_t hit_settings;
  settings_t settings;
  logic convert_ready;
  beat_t convert_beat;
  cluster_t [Slots-1:0] clusters;
  logic [Slots-1:0] open_slot;
  logic apply;
  logic fold;
  logic advance;
  logic stage_valid;
  beat_t stage;
  logic [Slots-1:0] stage_match;
  logic [Slots-1:0] stage_target;
  logic [Slots-1:0] stage_target_inverse;
  logic [Slots-1:0] stage_pending;
  logic [Slots-1:0] stage_source;
  logic [Slots-1:0] stage_source_inverse;
  logic ram_ready;
  logic ram_req;
  logic ram_write;
  logic [TableAddrW-1:0] ram_addr;
  record_t ram_wdata;
  logic ram_rvalid;
  record_t ram_rdata;
  logic ram_rpoison;
  logic table_cand_valid;
  logic cand_in_ready;
  candidate_t table_cand;
  logic table_trigger_valid;
  logic trigger_in_ready;
  logic trigger_room;
  trigger_event_t table_trigger;
  // verilator lint_off UNUSEDSIGNAL
  // The candidate queue is paced by its ready alone.
  logic [$clog2(CandDepth + 1)-1:0] cand_level;
  // verilator lint_on UNUSEDSIGNAL
  logic [$clog2(TriggerDepth + 1)-1:0] trigger_level;
  logic [$clog2(ErrorDepth + 1)-1:0] error_level;
  logic error_room;
  logic store_error_valid;
  error_event_t store_error;
  logic error_in_ready;
  logic [GrainW-1:0] grain;
  logic scrub_req;
  logic [ScrubAddrW-1:0] scrub_addr;
  logic scrub_gnt;
  logic [GrainW-1:0] retire_grain_q;
  logic progress_out;

  // Check that a candidate is zero outside the fields of a progress event
  function automatic logic progress_fields_only(candidate_t candidate);
    candidate_t rest;
    rest = candidate;
    rest.beam = '0;
    rest.epoch = '0;
    rest.sample_time[SampleTimeW-1:3] = '0;
    return rest == '0;
  endfunction

  // Hold the input until the table is initialized
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done && !init_i;
    end
  end

  assign init_done_o = init_done;

  // Pick the settings of the epoch of a header as it arrives
  assign hit_settings = '{
          link_sweep: config_i.link_sweep,
          link_time: config_i.link_time,
          link_width: config_i.link_width,
          trigger_threshold: config_i.trigger_threshold,
          beams_log2: config_i.beams_log2
      };

  // Take hits and their settings through a skid buffer
  nsp_skid_buffer #(
      .Width($bits(hit_beat_t) + $bits(settings_t))
  ) u_hit_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(hit_valid_i && init_done_q),
      .in_ready_o(hit_skid_ready),
      .in_data_i({hit_i, hit_settings}),
      .out_valid_o(hit_valid),
      .out_ready_i(hit_ready),
      .out_data_o({hit, settings})
  );

  // Register the ready to the boxcar from the skid buffer's next state. The skid buffer's own
  // flag steers every data bit, so the port gets a flop that drives nothing else.
  assign hit_skid_ready_next = hit_ready || !hit_valid
      || (hit_skid_ready && !(hit_valid_i && init_done_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_ready_q <= 1'b0;
    end else begin
      hit_ready_q <= hit_skid_ready_next && init_done && !init_i;
    end
  end

  assign hit_ready_o = hit_ready_q;

  nsp_cluster_convert u_convert (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(init_done_q),
      .settings_i(settings),
      .in_valid_i(hit_valid),
      .in_ready_o(hit_ready),
      .in_i(hit),
      .out_valid_o(convert_valid),
      .out_ready_i(convert_ready),
      .out_o(convert_beat)
  );

  nsp_cluster_match u_match (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(convert_valid),
      .in_ready_o(convert_ready),
      .in_i(convert_beat),
      .clusters_i(clusters),
      .open_slot_i(open_slot),
      .apply_i(apply),
      .fold_i(fold),
      .advance_i(advance),
      .stage_valid_o(stage_valid),
      .stage_o(stage),
      .stage_match_o(stage_match),
      .stage_target_o(stage_target),
      .stage_target_inverse_o(stage_target_inverse),
      .stage_pending_o(stage_pending),
      .stage_source_o(stage_source),
      .stage_source_inverse_o(stage_source_inverse)
  );

  nsp_cluster_table u_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .stage_valid_i(stage_valid),
      .stage_i(stage),
      .stage_match_i(stage_match),
      .stage_target_i(stage_target),
      .stage_target_inverse_i(stage_target_inverse),
      .stage_pending_i(stage_pending),
      .stage_source_i(stage_source),
      .stage_source_inverse_i(stage_source_inverse),
      .advance_o(advance),
      .apply_o(apply),
      .fold_o(fold),
      .clusters_o(clusters),
      .open_slot_o(open_slot),
      .ram_ready_i(ram_ready),
      .ram_req_o(ram_req),
      .ram_write_o(ram_write),
      .ram_addr_o(ram_addr),
      .ram_wdata_o(ram_wdata),
      .ram_rvalid_i(ram_rvalid),
      .ram_rdata_i(ram_rdata),
      .ram_rpoison_i(ram_rpoison),
      .cand_valid_o(table_cand_valid),
      .cand_ready_i(cand_in_ready),
      .cand_o(table_cand),
      .trigger_valid_o(table_trigger_valid),
      .trigger_room_i(trigger_room),
      .trigger_o(table_trigger),
      .retire_o(retire_o),
      .grain_o(grain)
  );

  // Gate table traffic on initialization and error-queue room
  assign error_room = 32'(error_level) + ErrorReserve <= ErrorDepth;
  assign ram_ready  = init_done_q && error_room;

  nsp_cluster_store u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(init_done),
      .req_i(ram_req),
      .write_i(ram_write),
      .addr_i(ram_addr),
      .wdata_i(ram_wdata),
      .rvalid_o(ram_rvalid),
      .rdata_o(ram_rdata),
      .rpoison_o(ram_rpoison),
      .scrub_req_i(scrub_req),
      .scrub_addr_i(scrub_addr),
      .scrub_gnt_o(scrub_gnt),
      .grain_i(grain),
      .error_valid_o(store_error_valid),
      .error_o(store_error)
  );

  scrub_answer_t scrub_answer;

  // Walk every word of every table bank
  nsp_scrub_walk #(
      .NumRams(1),
      .Depth  (TableBanks * TableDepth),
      .Spacing(4)
  ) u_scrub_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (scrub_req_i && !scrub_answer_o.gnt && error_room && init_done_q),
      .answer_o  (scrub_answer),
      .ram_req_o (scrub_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i (scrub_gnt)
  );

  // Register the scrub answer at the unit's edge and mask the request in the cycle of a registered
  // grant, which nsp_ctrl still holds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_answer_o <= '0;
    end else begin
      scrub_answer_o <= scrub_answer;
    end
  end

  // Report the grain of the latest retired item
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_grain_q <= '0;
    end else if (retire_o.valid) begin
      retire_grain_q <= grain;
    end
  end

  assign retire_grain_o = retire_grain_q;

  // Every table error covers one grain
  assign error_span_o   = '0;

  // Queue the outputs
  nsp_cluster_queue #(
      .Width(CandW),
      .Depth(CandDepth)
  ) u_cand_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(table_cand_valid),
      .in_ready_o(cand_in_ready),
      .in_data_i(table_cand),
      .out_valid_o(cand_valid_o),
      .out_ready_i(cand_ready_i),
      .out_data_o(cand_o),
      .level_o(cand_level)
  );

  // A trigger snapshot is pushed the cycle after its hit, so the hit needs room for two. A header
  // waits for the same room before its progress event is pushed.
  assign trigger_room = 32'(trigger_level) + 2 <= TriggerDepth;

  nsp_cluster_queue #(
      .Width(TriggerEventW),
      .Depth(TriggerDepth)
  ) u_trigger_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(table_trigger_valid),
      .in_ready_o(trigger_in_ready),
      .in_data_i(table_trigger),
      .out_valid_o(trigger_valid_o),
      .out_ready_i(trigger_ready_i),
      .out_data_o(trigger_o),
      .level_o(trigger_level)
  );

  assign progress_out = trigger_valid_o && trigger_o.kind == TriggerProgress;

  nsp_cluster_queue #(
      .Width(ErrorW),
      .Depth(ErrorDepth)
  ) u_error_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(store_error_valid),
      .in_ready_o(error_in_ready),
      .in_data_i(store_error),
      .out_valid_o(error_valid_o),
      .out_ready_i(error_ready_i),
      .out_data_o(error_o),
      .level_o(error_level)
  );

  `NSP_ASSERT(TriggerNotLost, table_trigger_valid |-> trigger_in_ready)
  `NSP_ASSERT(ErrorNotLost, store_error_valid |-> error_in_ready)
  `NSP_ASSERT(NoHitBeforeInit, hit_ready_o |-> init_done)
  `NSP_ASSERT(HitReadyCopy, hit_ready_o == (hit_skid_ready && init_done_q))
  `NSP_ASSERT(CandHeld, cand_valid_o && !cand_ready_i |=> cand_valid_o && $stable(cand_o))
  `NSP_ASSERT(TriggerHeld, trigger_valid_o && !trigger_ready_i |=> trigger_valid_o && $stable
                           (trigger_o))
  `NSP_ASSERT(ProgressFieldsOnly, progress_out |-> progress_fields_only(trigger_o.candidate))
  `NSP_ASSERT(ErrorHeld, error_valid_o && !error_ready_i |=> error_valid_o && $stable(error_o))
  `NSP_ASSERT_KNOWN(HitReadyKnown, hit_ready_o)
  `NSP_ASSERT_KNOWN(RetireKnown, retire_o.valid)

endmodule
