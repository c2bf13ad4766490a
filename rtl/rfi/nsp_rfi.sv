// RFI cleaning unit

`include "nsp_assert.svh"

module nsp_rfi
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_rfi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Memory initialization
    input  logic init_i,
    output logic init_done_o,

    // Ingest tiles
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  tile_beat_t in_data_i,

    // Cleaned samples to the ladder
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output clean_beat_t out_data_o,

    // Configuration of every epoch
    input config_t config_i[NumEpochs],

    // Host mask
    output mask_read_t        mask_read_o,
    input  logic              mask_valid_i,
    input  logic       [31:0] mask_data_i,

    // Counter window
    input  counter_read_t        counter_read_i,
    output logic          [31:0] counter_data_o,

    // Error events, each covering one grain
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o,

    // Patrol scrub of the channel state
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o
);

  localparam int unsigned Lanes = GroupChannels;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned ScrubSpacing = 4;
  localparam int unsigned CounterWordW = 64;
  localparam int unsigned ErrorDepth = 4;
  localparam int unsigned ErrorLevelW = $clog2(ErrorDepth + 1);

  // Collection side
  logic state_req;
  logic state_write;
  logic [StateAddrW-1:0] state_addr;
  channel_state_t [Lanes-1:0] state_wdata;
  logic [Lanes-1:0] state_gnt;
  logic [Lanes-1:0] state_rvalid;
  channel_state_t [Lanes-1:0] state_rdata;
  logic [Lanes-1:0] state_rpoison;
  logic [Lanes-1:0] state_init_done;
  logic [Lanes-1:0] state_error_valid;
  logic [Lanes-1:0] state_error_uncorrectable;
  logic [Lanes-1:0][StateAddrW-1:0] state_error_addr;
  logic [Lanes-1:0] scrub_req;
  logic [StateAddrW-1:0] scrub_addr;
  logic [Lanes-1:0] scrub_gnt;
  logic state_push_ready;
  logic [ErrorLevelW-1:0] state_level;
  logic buffer_write;
  logic [SpanAddrW-1:0] buffer_addr;
  clean_word_t buffer_wdata;
  logic span_valid;
  logic span_ready;
  span_t span;
  logic [MaxSpan-1:0][SumW-1:0] span_sum;
  logic [MaxSpan-1:0][CountW-1:0] span_count;
  logic counts_valid;
  logic [BeamW-1:0] counts_beam;
  logic [31:0] counts_excised;
  logic [31:0] counts_masked;
  item_header_t collect_header;
  logic [GrainW-1:0] collect_grain;
  logic [GroupW-1:0] collect_group;

  // Buffer bookkeeping
  logic fill_buffer_q;
  logic drain_buffer_q;
  logic [1:0] busy_q;
  logic [1:0] described_q;
  span_t [1:0] described_span_q;
  logic [1:0][MaxSpan-1:0][CleanW-1:0] described_mean_q;
  span_t pending_span_q;
  logic pending_buffer_q;
  logic mean_valid;
  logic [MaxSpan-1:0][CleanW-1:0] mean;
  logic span_done;
  logic drain_read;
  logic [SpanAddrW-1:0] drain_addr;
  logic [SpanCodeW-1:0] buffer_code;
  logic [1:0][SpanCodeW-1:0] buffer_rdata;
  logic drain_error;
  logic drain_uncorrectable;
  item_header_t drain_header;
  logic [GroupW-1:0] drain_group;
  logic drain_hold;

  nsp_rfi_collect u_collect (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (init_done_o),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready_o),
      .in_data_i       (in_data_i),
      .config_i        (config_i),
      .state_req_o     (state_req),
      .state_write_o   (state_write),
      .state_addr_o    (state_addr),
      .state_wdata_o   (state_wdata),
      .state_gnt_i     (&state_gnt),
      .state_rvalid_i  (state_rvalid[0]),
      .state_rdata_i   (state_rdata),
      .state_rpoison_i (state_rpoison),
      .mask_read_o     (mask_read_o),
      .mask_valid_i    (mask_valid_i),
      .mask_data_i     (mask_data_i),
      .buffer_free_i   (!busy_q[fill_buffer_q]),
      .buffer_write_o  (buffer_write),
      .buffer_addr_o   (buffer_addr),
      .buffer_wdata_o  (buffer_wdata),
      .span_valid_o    (span_valid),
      .span_ready_i    (span_ready),
      .span_o          (span),
      .span_sum_o      (span_sum),
      .span_count_o    (span_count),
      .counts_valid_o  (counts_valid),
      .counts_beam_o   (counts_beam),
      .counts_excised_o(counts_excised),
      .counts_masked_o (counts_masked),
      .header_o        (collect_header),
      .grain_o         (collect_grain),
      .group_o         (collect_group)
  );

  // Channel state, one SECDED RAM per lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_state
    nsp_ecc_ram #(
        .DataW($bits(channel_state_t)),
        .Depth(StateDepth)
    ) u_state (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .init_i               (init_i),
        .init_done_o          (state_init_done[lane]),
        .req_i                (state_req),
        .write_i              (state_write),
        .addr_i               (state_addr),
        .wdata_i              (state_wdata[lane]),
        .gnt_o                (state_gnt[lane]),
        .rvalid_o             (state_rvalid[lane]),
        .rdata_o              (state_rdata[lane]),
        .rpoison_o            (state_rpoison[lane]),
        .scrub_req_i          (scrub_req[lane]),
        .scrub_addr_i         (scrub_addr),
        .scrub_gnt_o          (scrub_gnt[lane]),
        .error_valid_o        (state_error_valid[lane]),
        .error_uncorrectable_o(state_error_uncorrectable[lane]),
        .error_addr_o         (state_error_addr[lane])
    );
  end

  // Walk every state word of every lane in the cycles that the collector leaves free. One scrub
  // is in flight at a time and starts only with the state error queue empty, so its find and
  // that of a functional read always fit.
  nsp_scrub_walk #(
      .NumRams(Lanes),
      .Depth  (StateDepth),
      .Spacing(ScrubSpacing)
  ) u_scrub_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (scrub_req_i && init_done_o && (state_level == '0)),
      .answer_o  (scrub_answer_o),
      .ram_req_o (scrub_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i (scrub_gnt)
  );

  // Encode cleaned words for the span buffers
  logic [SpanGranules*GranuleW-1:0] buffer_padded;
  assign buffer_padded = (SpanGranules * GranuleW)'(buffer_wdata);

  for (genvar granule = 0; granule < SpanGranules; granule++) begin : gen_encode
    nsp_secded_72_64_enc u_encode (
        .data_i(buffer_padded[granule*GranuleW+:GranuleW]),
        .code_o(buffer_code[granule*(GranuleW+CheckW)+:(GranuleW+CheckW)])
    );
  end

  // Two span buffers, one filling while the other drains
  for (genvar buffer = 0; buffer < 2; buffer++) begin : gen_buffer
    logic filling;
    logic draining;

    assign filling  = buffer_write && (fill_buffer_q == 1'(buffer));
    assign draining = drain_read && (drain_buffer_q == 1'(buffer));

    nsp_ram_1rw #(
        .Width(SpanCodeW),
        .Depth(SpanDepth)
    ) u_buffer (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(filling || draining),
        .write_i(filling),
        .addr_i(filling ? buffer_addr : drain_addr),
        .wdata_i(buffer_code),
        .broadcast_i(1'b0),
        .row_last_o(),
        .rdata_o(buffer_rdata[buffer])
    );
  end

  // Compute the zero-DM means of each finished span
  nsp_rfi_zero_dm u_zero_dm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (span_valid),
      .in_ready_o (span_ready),
      .in_sum_i   (span_sum),
      .in_count_i (span_count),
      .out_valid_o(mean_valid),
      .out_ready_i(1'b1),
      .out_mean_o (mean)
  );

  // Track which buffer fills, which drains and which spans are described
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_buffer_q <= 1'b0;
      drain_buffer_q <= 1'b0;
      busy_q <= '0;
      described_q <= '0;
      described_span_q <= '0;
      described_mean_q <= '0;
      pending_span_q <= '0;
      pending_buffer_q <= 1'b0;
    end else begin
      if (span_valid && span_ready) begin
        pending_span_q <= span;
        pending_buffer_q <= fill_buffer_q;
        fill_buffer_q <= !fill_buffer_q;
        busy_q[fill_buffer_q] <= 1'b1;
      end
      if (mean_valid) begin
        described_q[pending_buffer_q] <= 1'b1;
        described_span_q[pending_buffer_q] <= pending_span_q;
        described_mean_q[pending_buffer_q] <= mean;
      end
      if (span_done) begin
        described_q[drain_buffer_q] <= 1'b0;
        busy_q[drain_buffer_q] <= 1'b0;
        drain_buffer_q <= !drain_buffer_q;
      end
    end
  end

  nsp_rfi_drain u_drain (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .hold_i               (drain_hold),
      .span_valid_i         (described_q[drain_buffer_q]),
      .span_done_o          (span_done),
      .span_i               (described_span_q[drain_buffer_q]),
      .mean_i               (described_mean_q[drain_buffer_q]),
      .read_o               (drain_read),
      .read_addr_o          (drain_addr),
      .read_code_i          (buffer_rdata[drain_buffer_q]),
      .out_valid_o          (out_valid_o),
      .out_ready_i          (out_ready_i),
      .out_data_o           (out_data_o),
      .error_o              (drain_error),
      .error_uncorrectable_o(drain_uncorrectable),
      .error_header_o       (drain_header),
      .error_group_o        (drain_group)
  );

  // Per-beam excision and mask counters
  logic counters_ready_q;
  logic [BeamW:0] init_beam_q;
  logic counts_pending_q;
  logic [BeamW-1:0] counts_beam_q;
  logic [31:0] counts_excised_q;
  logic [31:0] counts_masked_q;
  logic update_read_q;
  logic counter_hit;
  logic counter_hit_q;
  logic counter_field_q;
  logic counter_read;
  logic update_read;
  logic counter_write;
  logic [BeamW-1:0] counter_write_beam;
  logic [CounterWordW-1:0] counter_write_data;
  logic [CounterWordW-1:0] counter_rdata;
  logic [31:0] counter_data_q;

  assign counter_hit = counter_read_i.valid
      && ((counter_read_i.index == CounterIndexW'(CountExcised))
          || (counter_read_i.index == CounterIndexW'(CountMasked)));
  assign update_read = counters_ready_q && counts_pending_q && !counter_hit && !update_read_q;
  assign counter_read = counter_hit || update_read;

  always_comb begin
    counter_write = 1'b0;
    counter_write_beam = counts_beam_q;
    counter_write_data = '0;
    if (!counters_ready_q) begin
      counter_write = init_beam_q < (BeamW + 1)'(MaxBeams);
      counter_write_beam = BeamW'(init_beam_q);
    end else if (update_read_q) begin
      counter_write = 1'b1;
      counter_write_data = {
        counter_rdata[63:32] + counts_masked_q, counter_rdata[31:0] + counts_excised_q
      };
    end
  end

  nsp_ram_1r1w #(
      .Width(CounterWordW),
      .Depth(MaxBeams)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (counter_write),
      .write_addr_i(counter_write_beam),
      .write_data_i(counter_write_data),
      .read_i      (counter_read),
      .read_addr_i (counter_hit ? counter_read_i.beam : counts_beam_q),
      .read_data_o (counter_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_ready_q <= 1'b0;
      init_beam_q <= '0;
      counts_pending_q <= 1'b0;
      counts_beam_q <= '0;
      counts_excised_q <= '0;
      counts_masked_q <= '0;
      update_read_q <= 1'b0;
      counter_hit_q <= 1'b0;
      counter_field_q <= 1'b0;
      counter_data_q <= '0;
    end else begin
      if (init_i) begin
        counters_ready_q <= 1'b0;
        init_beam_q <= '0;
      end else if (!counters_ready_q) begin
        if (init_beam_q == (BeamW + 1)'(MaxBeams)) begin
          counters_ready_q <= 1'b1;
        end else begin
          init_beam_q <= init_beam_q + 1'b1;
        end
      end
      if (counts_valid) begin
        counts_pending_q <= 1'b1;
        counts_beam_q <= counts_beam;
        counts_excised_q <= counts_excised;
        counts_masked_q <= counts_masked;
      end else if (update_read_q) begin
        counts_pending_q <= 1'b0;
      end
      update_read_q <= update_read;
      counter_hit_q <= counter_hit;
      if (counter_hit) begin
        counter_field_q <= (counter_read_i.index == CounterIndexW'(CountMasked));
      end
      counter_data_q <= '0;
      if (counter_hit_q) begin
        counter_data_q <= counter_field_q ? counter_rdata[63:32] : counter_rdata[31:0];
      end
    end
  end

  assign counter_data_o = counter_data_q;
  assign init_done_o = (&state_init_done) && counters_ready_q;

  // Queue state and buffer errors for the error log
  logic state_push;
  logic state_scrub;
  logic [LaneW-1:0] scrub_lane;
  logic drain_push_ready;
  error_event_t state_event;
  error_event_t drain_event;
  logic state_out_valid;
  logic drain_out_valid;
  error_event_t state_out;
  error_event_t drain_out;
  logic [ErrorLevelW-1:0] drain_level;

  // A report without read data comes from a scrub read, which reaches one lane at a time
  assign state_push  = |state_error_valid;
  assign state_scrub = !state_rvalid[0];

  always_comb begin
    scrub_lane = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (state_error_valid[lane]) begin
        scrub_lane = LaneW'(lane);
      end
    end
  end

  always_comb begin
    state_event.unit = UnitRfi;
    if (state_scrub) begin
      state_event.kind = state_error_uncorrectable[scrub_lane] ? ErrScrubUncorrectable
          : ErrScrubCorrectable;
      state_event.beam = '0;
      state_event.grain = collect_grain;
      state_event.detail = scrub_detail(ScrubDetailRamW'(scrub_lane),
                                        ScrubDetailRamLsb'(state_error_addr[scrub_lane]));
    end else begin
      state_event.kind = (|(state_error_valid & state_error_uncorrectable)) ? ErrUncorrectable
          : ErrCorrectable;
      state_event.beam = collect_header.beam;
      state_event.grain = collect_grain;
      state_event.detail = DetailW'(collect_group);
    end
  end

  assign drain_event.kind   = drain_uncorrectable ? ErrUncorrectable : ErrCorrectable;
  assign drain_event.unit   = UnitRfi;
  assign drain_event.beam   = drain_header.beam;
  assign drain_event.grain  = drain_header.grain;
  assign drain_event.detail = DetailW'(drain_group) | DetailW'(1 << (DetailW - 1));

  nsp_fifo_sync #(
      .Width($bits(error_event_t)),
      .Depth(ErrorDepth)
  ) u_state_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (state_push),
      .in_ready_o (state_push_ready),
      .in_data_i  (state_event),
      .out_valid_o(state_out_valid),
      .out_ready_i(error_ready_i),
      .out_data_o (state_out),
      .level_o    (state_level)
  );

  nsp_fifo_sync #(
      .Width($bits(error_event_t)),
      .Depth(ErrorDepth)
  ) u_drain_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drain_error),
      .in_ready_o (drain_push_ready),
      .in_data_i  (drain_event),
      .out_valid_o(drain_out_valid),
      .out_ready_i(error_ready_i && !state_out_valid),
      .out_data_o (drain_out),
      .level_o    (drain_level)
  );

  // Stop buffer reads while their errors could not be queued
  assign drain_hold = drain_level > ErrorLevelW'(1);
  assign error_valid_o = state_out_valid || drain_out_valid;
  assign error_o = state_out_valid ? state_out : drain_out;
  assign error_span_o = '0;

  // Check bookkeeping and the error queues
  `NSP_ASSERT(LanesInStep, state_rvalid == {Lanes{state_rvalid[0]}})
  `NSP_ASSERT(StateErrorsFit, state_push |-> state_push_ready)
  `NSP_ASSERT(OneScrubLane, state_push && state_scrub |-> $onehot(state_error_valid))
  `NSP_ASSERT(DrainErrorsFit, drain_error |-> drain_push_ready)
  `NSP_ASSERT(CountsNotOverrun, counts_valid |-> !counts_pending_q || update_read_q)
  `NSP_ASSERT(FillNeverDrains, buffer_write |-> !(busy_q[fill_buffer_q]))

endmodule
