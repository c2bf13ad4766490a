// Novara-SPS top level

`include "nsp_assert.svh"

module nsp_top
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Packet input
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [AxisDataW-1:0] s_axis_tdata_i,
    input  logic                 s_axis_tlast_i,

    // Register access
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

    // External memory write address
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,

    // External memory write data
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,

    // External memory write response
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,

    // External memory read address
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,

    // External memory read data
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,

    // Trigger records
    output logic                trig_valid_o,
    input  logic                trig_ready_i,
    output logic [TriggerW-1:0] trig_data_o,

    // Interrupt
    output logic irq_o

);

  // Reset and configuration
  logic rst_n;
  config_t configs[NumEpochs];
  config_t [NumEpochs-1:0] configs_packed;
  config_t current_config;
  logic [EpochW-1:0] epoch;
  logic [15:0] frame_grains;

  // Control unit side ports
  beam_query_t beam_query;
  beam_reply_t beam_reply;
  logic jump_taken;
  plan_read_t plan_read;
  logic plan_valid;
  plan_entry_t plan_data;
  logic plan_poison;
  mask_read_t mask_read;
  logic mask_valid;
  logic [31:0] mask_data;
  counter_read_t counter_read;
  logic [31:0] counter_data;
  logic init;
  logic init_done;
  logic init_busy;
  logic error_valid;
  logic error_ready;
  error_event_t error_event;
  logic [EventSpanW-1:0] error_span;
  logic [GrainW-1:0] retire_grain;
  logic [31:0] ingest_error_lost;
  logic [31:0] cand_error_lost;
  logic [NumScrubGroups-1:0] scrub_req;
  scrub_answer_t [NumScrubGroups-1:0] scrub_answer;
  epoch_pulse_t issue;
  epoch_pulse_t ingest_pending;
  logic [GrainW-1:0] ingest_pending_grain;
  epoch_pulse_t retire;
  logic [GrainW-1:0] grain;
  logic frame_tick;
  ring_config_t ring_config;
  logic ring_clear;
  logic [RingIndexW-1:0] ring_write_index;
  logic ring_fault;
  logic cand_overflow;
  fault_limits_t fault_limits;
  span_report_t span_report;

  // Streams between the units
  logic tile_valid;
  logic tile_ready;
  tile_beat_t tile;
  logic clean_valid;
  logic clean_ready;
  clean_beat_t clean;
  logic ladder_valid;
  logic ladder_ready;
  ladder_beat_t ladder;
  logic near_valid;
  logic near_ready;
  row_beat_t near_rows;
  logic far_to_boxcar_in_valid;
  logic far_to_boxcar_in_ready;
  row_beat_t far_to_boxcar_in_data;
  logic far_to_boxcar_valid;
  logic far_to_boxcar_ready;
  row_beat_t far_to_boxcar_data;
  logic hit_valid;
  logic hit_ready;
  hit_beat_t hit;
  logic cand_valid;
  logic cand_ready;
  candidate_t cand;
  logic trigger_event_valid;
  logic trigger_event_ready;
  trigger_event_t trigger_event;
  trigger_t trigger_record;
  config_t cluster_config;

  // Memory clients
  logic [NumClients-1:0] mem_req_valid;
  logic [NumClients-1:0] mem_req_ready;
  mem_request_t [NumClients-1:0] mem_req;
  logic [NumClients-1:0] mem_write_valid;
  logic [NumClients-1:0] mem_write_ready;
  mem_write_t [NumClients-1:0] mem_write;
  logic [NumClients-1:0] mem_read_valid;
  logic [NumClients-1:0] mem_read_ready;
  mem_read_t [NumClients-1:0] mem_read;
  logic [NumClients-1:0] mem_response_valid;
  mem_write_response_t [NumClients-1:0] mem_response;

  // Plan port clients, the near engine first
  plan_read_t [1:0] engine_plan_read;
  logic [1:0] engine_plan_ready;
  logic [1:0] engine_plan_valid;

  // Error sources
  localparam int unsigned ErrorSources = 10;
  logic [ErrorSources-1:0] unit_error_valid;
  logic [ErrorSources-1:0] unit_error_ready;
  error_event_t [ErrorSources-1:0] unit_error;
  logic [ErrorSources-1:0][EventSpanW-1:0] unit_error_span;

  // Initialization and counters of the units
  logic [8:0] unit_init_done;
  logic [31:0] ingest_counter;
  logic [31:0] rfi_counter;
  logic [31:0] far_counter;
  logic [RetireCountW-1:0] boxcar_retired;
  logic [31:0] boxcar_counter;
  logic [31:0] cand_counter;

  nsp_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  for (genvar slot = 0; slot < NumEpochs; slot++) begin : gen_configs
    assign configs_packed[slot] = configs[slot];
  end
  assign current_config = configs[epoch];

  // Control, registers and initialization
  nsp_ctrl u_ctrl (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .pprot_i           (pprot_i),
    .pready_o          (pready_o),
    .prdata_o          (prdata_o),
    .pslverr_o         (pslverr_o),
    .grain_i           (grain),
    .frame_tick_i      (frame_tick),
    .config_o          (configs),
    .epoch_o           (epoch),
    .frame_grains_o    (frame_grains),
    .issue_i           (issue),
    .pending_i         (ingest_pending),
    .pending_grain_i   (ingest_pending_grain),
    .retire_i          (retire),
    .beam_query_i      (beam_query),
    .beam_reply_o      (beam_reply),
    .jump_taken_o      (jump_taken),
    .plan_read_i       (plan_read),
    .plan_valid_o      (plan_valid),
    .plan_data_o       (plan_data),
    .plan_poison_o     (plan_poison),
    .mask_read_i       (mask_read),
    .mask_valid_o      (mask_valid),
    .mask_data_o       (mask_data),
    .counter_read_o    (counter_read),
    .counter_data_i    (counter_data),
    .init_o            (init),
    .init_done_i       (init_done),
    .init_busy_o       (init_busy),
    .error_valid_i     (error_valid),
    .error_ready_o     (error_ready),
    .error_i           (error_event),
    .error_span_i      (error_span),
    .span_report_i     (span_report),
    .retire_grain_i    (retire_grain),
    .event_lost_i      (ingest_error_lost),
    .cand_event_lost_i (cand_error_lost),
    .scrub_req_o       (scrub_req),
    .scrub_answer_i    (scrub_answer),
    .ring_config_o     (ring_config),
    .ring_write_index_i(ring_write_index),
    .ring_fault_i      (ring_fault),
    .ring_clear_o      (ring_clear),
    .cand_overflow_i   (cand_overflow),
    .fault_limits_o    (fault_limits),
    .irq_o             (irq_o)
  );

  // Packet ingest
  logic ingest_tready;

  nsp_ingest u_ingest (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .s_axis_tvalid_i(s_axis_tvalid_i && !init_busy),
    .s_axis_tready_o(ingest_tready),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tlast_i (s_axis_tlast_i),
    .config_i       (current_config),
    .epoch_i        (epoch),
    .flush_cycles_i (fault_limits.flush_timeout),
    .frame_grains_i (frame_grains),
    .init_i         (init),
    .init_done_o    (unit_init_done[0]),
    .beam_query_o   (beam_query),
    .beam_reply_i   (beam_reply),
    .jump_taken_i   (jump_taken),
    .tile_valid_o   (tile_valid),
    .tile_ready_i   (tile_ready),
    .tile_o         (tile),
    .error_valid_o  (unit_error_valid[0]),
    .error_ready_i  (unit_error_ready[0]),
    .error_o        (unit_error[0]),
    .error_span_o   (unit_error_span[0]),
    .error_lost_o   (ingest_error_lost),
    .scrub_req_i    (scrub_req[ScrubIngest]),
    .scrub_answer_o (scrub_answer[ScrubIngest]),
    .counter_read_i (counter_read),
    .counter_data_o (ingest_counter),
    .issue_o        (issue),
    .pending_o      (ingest_pending),
    .pending_grain_o(ingest_pending_grain),
    .grain_o        (grain),
    .frame_tick_o   (frame_tick),
    .span_valid_o   (span_report.valid),
    .span_beam_o    (span_report.beam),
    .span_grain_o   (span_report.grain),
    .span_missing_o (span_report.missing),
    .span_complete_o(span_report.complete)
  );

  // No port accepts a transfer while the logic behind it initializes.
  assign s_axis_tready_o = ingest_tready && !init_busy;

  // Cleaning
  nsp_rfi u_rfi (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_i        (init),
    .init_done_o   (unit_init_done[1]),
    .in_valid_i    (tile_valid),
    .in_ready_o    (tile_ready),
    .in_data_i     (tile),
    .out_valid_o   (clean_valid),
    .out_ready_i   (clean_ready),
    .out_data_o    (clean),
    .config_i      (configs),
    .mask_read_o   (mask_read),
    .mask_valid_i  (mask_valid),
    .mask_data_i   (mask_data),
    .counter_read_i(counter_read),
    .counter_data_o(rfi_counter),
    .error_valid_o (unit_error_valid[1]),
    .error_ready_i (unit_error_ready[1]),
    .error_o       (unit_error[1]),
    .error_span_o  (unit_error_span[1]),
    .scrub_req_i   (scrub_req[ScrubRfi]),
    .scrub_answer_o(scrub_answer[ScrubRfi])
  );

  // Time-decimation ladder
  nsp_ladder u_ladder (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .init_i       (init),
    .init_done_o  (unit_init_done[6]),
    .in_valid_i   (clean_valid),
    .in_ready_o   (clean_ready),
    .in_data_i    (clean),
    .out_valid_o  (ladder_valid),
    .out_ready_i  (ladder_ready),
    .out_data_o   (ladder),
    .error_valid_o(unit_error_valid[2]),
    .error_ready_i(unit_error_ready[2]),
    .error_o      (unit_error[2]),
    .error_span_o (unit_error_span[2]),
    .scrub_req_i  (scrub_req[ScrubLadder]),
    .scrub_answer_o(scrub_answer[ScrubLadder])
  );

  // Transform stages 1 to 6
  nsp_fdmt_near u_near (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .config_i     (configs_packed),
    .init_i       (init),
    .init_done_o  (unit_init_done[2]),
    .in_valid_i   (ladder_valid),
    .in_ready_o   (ladder_ready),
    .in_data_i    (ladder),
    .out_valid_o  (near_valid),
    .out_ready_i  (near_ready),
    .out_data_o   (near_rows),
    .plan_read_o  (engine_plan_read[0]),
    .plan_ready_i (engine_plan_ready[0]),
    .plan_valid_i (engine_plan_valid[0]),
    .plan_data_i  (plan_data),
    .error_valid_o(unit_error_valid[3]),
    .error_ready_i(unit_error_ready[3]),
    .error_o      (unit_error[3]),
    .error_span_o (unit_error_span[3]),
    .scrub_req_i  (scrub_req[ScrubNear]),
    .scrub_answer_o(scrub_answer[ScrubNear])
  );

  // Transform stages 7 onward
  nsp_fdmt_far u_far (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .config_i        (configs_packed),
    .init_i          (init),
    .init_done_o     (unit_init_done[3]),
    .in_valid_i      (near_valid),
    .in_ready_o      (near_ready),
    .in_data_i       (near_rows),
    .out_valid_o     (far_to_boxcar_in_valid),
    .out_ready_i     (far_to_boxcar_in_ready),
    .out_data_o      (far_to_boxcar_in_data),
    .plan_read_o     (engine_plan_read[1]),
    .plan_ready_i    (engine_plan_ready[1]),
    .plan_data_i     (plan_data),
    .req_valid_o     (mem_req_valid[ClientFar]),
    .req_ready_i     (mem_req_ready[ClientFar]),
    .req_o           (mem_req[ClientFar]),
    .write_valid_o   (mem_write_valid[ClientFar]),
    .write_ready_i   (mem_write_ready[ClientFar]),
    .write_o         (mem_write[ClientFar]),
    .read_valid_i    (mem_read_valid[ClientFar]),
    .read_ready_o    (mem_read_ready[ClientFar]),
    .read_i          (mem_read[ClientFar]),
    .response_valid_i(mem_response_valid[ClientFar]),
    .response_i      (mem_response[ClientFar]),
    .boxcar_retired_i(boxcar_retired),
    .counter_read_i  (counter_read),
    .counter_data_o  (far_counter),
    .error_valid_o   (unit_error_valid[4]),
    .error_ready_i   (unit_error_ready[4]),
    .error_o         (unit_error[4]),
    .error_span_o    (unit_error_span[4]),
    .scrub_req_i     (scrub_req[ScrubFar]),
    .scrub_answer_o  (scrub_answer[ScrubFar])
  );

  // Hold one whole item of final rows while the boxcar reads the item before it
  nsp_fdmt_far_items u_far_items (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .init_i       (init),
    .init_done_o  (unit_init_done[8]),
    .in_valid_i   (far_to_boxcar_in_valid),
    .in_ready_o   (far_to_boxcar_in_ready),
    .in_data_i    (far_to_boxcar_in_data),
    .out_valid_o  (far_to_boxcar_valid),
    .out_ready_i  (far_to_boxcar_ready),
    .out_data_o   (far_to_boxcar_data),
    .error_valid_o(unit_error_valid[9]),
    .error_ready_i(unit_error_ready[9]),
    .error_o      (unit_error[9]),
    .error_span_o (unit_error_span[9])
  );

  // Share the control unit's plan port between the two engines
  nsp_plan_arbiter #(
    .Clients(2)
  ) u_plan_arbiter (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .read_i (engine_plan_read),
    .ready_o(engine_plan_ready),
    .valid_o(engine_plan_valid),
    .read_o (plan_read),
    .valid_i(plan_valid)
  );

  // Boxcar search
  nsp_boxcar u_boxcar (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .init_i              (init),
    .init_done_o         (unit_init_done[7]),
    .config_i            (configs_packed),
    .in_valid_i          (far_to_boxcar_valid),
    .in_ready_o          (far_to_boxcar_ready),
    .in_data_i           (far_to_boxcar_data),
    .out_valid_o         (hit_valid),
    .out_ready_i         (hit_ready),
    .out_data_o          (hit),
    .mem_req_valid_o     (mem_req_valid[ClientBoxcar]),
    .mem_req_ready_i     (mem_req_ready[ClientBoxcar]),
    .mem_req_o           (mem_req[ClientBoxcar]),
    .mem_write_valid_o   (mem_write_valid[ClientBoxcar]),
    .mem_write_ready_i   (mem_write_ready[ClientBoxcar]),
    .mem_write_o         (mem_write[ClientBoxcar]),
    .mem_read_valid_i    (mem_read_valid[ClientBoxcar]),
    .mem_read_ready_o    (mem_read_ready[ClientBoxcar]),
    .mem_read_i          (mem_read[ClientBoxcar]),
    .mem_response_valid_i(mem_response_valid[ClientBoxcar]),
    .mem_response_i      (mem_response[ClientBoxcar]),
    .retired_o           (boxcar_retired),
    .counter_read_i      (counter_read),
    .counter_data_o      (boxcar_counter),
    .scrub_req_i         (scrub_req[ScrubBoxcar]),
    .scrub_answer_o      (scrub_answer[ScrubBoxcar]),
    .error_valid_o       (unit_error_valid[5]),
    .error_ready_i       (unit_error_ready[5]),
    .error_o             (unit_error[5]),
    .error_span_o        (unit_error_span[5])
  );

  // The cluster samples its configuration with each header, so give it the header's epoch
  assign cluster_config = configs[hit.header.epoch];

  // Clustering
  nsp_cluster u_cluster (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .init_i         (init),
    .init_done_o    (unit_init_done[4]),
    .config_i       (cluster_config),
    .hit_valid_i    (hit_valid),
    .hit_ready_o    (hit_ready),
    .hit_i          (hit),
    .cand_valid_o   (cand_valid),
    .cand_ready_i   (cand_ready),
    .cand_o         (cand),
    .trigger_valid_o(trigger_event_valid),
    .trigger_ready_i(trigger_event_ready),
    .trigger_o      (trigger_event),
    .retire_o       (retire),
    .retire_grain_o (retire_grain),
    .scrub_req_i    (scrub_req[ScrubCluster]),
    .scrub_answer_o (scrub_answer[ScrubCluster]),
    .error_valid_o  (unit_error_valid[6]),
    .error_ready_i  (unit_error_ready[6]),
    .error_o        (unit_error[6]),
    .error_span_o   (unit_error_span[6])
  );

  // Candidate ring and trigger port
  nsp_cand u_cand (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .init_i              (init),
    .init_done_o         (unit_init_done[5]),
    .config_i            (configs_packed),
    .cand_valid_i        (cand_valid),
    .cand_ready_o        (cand_ready),
    .cand_i              (cand),
    .trigger_valid_i     (trigger_event_valid),
    .trigger_ready_o     (trigger_event_ready),
    .trigger_i           (trigger_event),
    .mem_req_valid_o     (mem_req_valid[ClientCand]),
    .mem_req_ready_i     (mem_req_ready[ClientCand]),
    .mem_req_o           (mem_req[ClientCand]),
    .mem_write_valid_o   (mem_write_valid[ClientCand]),
    .mem_write_ready_i   (mem_write_ready[ClientCand]),
    .mem_write_o         (mem_write[ClientCand]),
    .mem_response_valid_i(mem_response_valid[ClientCand]),
    .mem_response_i      (mem_response[ClientCand]),
    .trig_valid_o        (trig_valid_o),
    .trig_ready_i        (trig_ready_i),
    .trig_data_o         (trigger_record),
    .ring_config_i       (ring_config),
    .ring_clear_i        (ring_clear),
    .ring_write_index_o  (ring_write_index),
    .ring_fault_o        (ring_fault),
    .cand_overflow_o     (cand_overflow),
    .counter_read_i      (counter_read),
    .counter_data_o      (cand_counter),
    .error_valid_o       (unit_error_valid[7]),
    .error_ready_i       (unit_error_ready[7]),
    .error_o             (unit_error[7]),
    .error_span_o        (unit_error_span[7]),
    .error_lost_o        (cand_error_lost)
  );

  assign trig_data_o = trigger_record;

  // The candidate writer never reads
  assign mem_read_ready[ClientCand] = 1'b1;

  // External memory master
  nsp_mem u_mem (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .configs_i       (configs_packed),
    .init_busy_i     (init_busy),
    .req_valid_i     (mem_req_valid),
    .req_ready_o     (mem_req_ready),
    .req_i           (mem_req),
    .write_valid_i   (mem_write_valid),
    .write_ready_o   (mem_write_ready),
    .write_i         (mem_write),
    .read_valid_o    (mem_read_valid),
    .read_ready_i    (mem_read_ready),
    .read_o          (mem_read),
    .response_valid_o(mem_response_valid),
    .response_o      (mem_response),
    .error_valid_o   (unit_error_valid[8]),
    .error_ready_i   (unit_error_ready[8]),
    .error_o         (unit_error[8]),
    .error_span_o    (unit_error_span[8]),
    .stats_o         (),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i)
  );

  // Merge the error events of every unit
  nsp_error_merge #(
    .Sources(ErrorSources)
  ) u_error_merge (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (unit_error_valid),
    .in_ready_o (unit_error_ready),
    .in_event_i (unit_error),
    .in_span_i  (unit_error_span),
    .out_valid_o(error_valid),
    .out_ready_i(error_ready),
    .out_event_o(error_event),
    .out_span_o (error_span)
  );

  // Collect initialization and counters
  assign init_done = &unit_init_done;
  assign counter_data = ingest_counter | rfi_counter | far_counter | boxcar_counter | cand_counter;

  // Sink the signals that no unit uses. The far engine takes plan data at its fixed latency without
  // a valid.
  logic unused;
  assign unused = ^{plan_poison, fault_limits, mem_read_valid[ClientCand],
                    mem_read[ClientCand], engine_plan_valid[1]};

  // Port checks
  `NSP_ASSERT(PacketInputHeldDuringInit, init_busy |-> !s_axis_tready_o, clk_i, rst_n)
  `NSP_ASSERT(NoMemoryTrafficDuringInit, init_busy |-> !m_axi_awvalid_o && !m_axi_arvalid_o, clk_i,
              rst_n)
  `NSP_ASSERT(UnitCountersExclusive,
              $onehot0({ingest_counter != '0, rfi_counter != '0, far_counter != '0,
                        boxcar_counter != '0, cand_counter != '0}), clk_i, rst_n)

endmodule
