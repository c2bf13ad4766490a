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

    // Patrol scrub of the channel state and the span buffers
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o
);

  localparam int unsigned Lanes = GroupChannels;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned ScrubSpacing = 4;
  localparam int unsigned CounterWordW = 64;
  localparam int unsigned ErrorDepth = 4;
  localparam int unsigned ErrorLevelW = $clog2(ErrorDepth + 1);
  localparam int unsigned SpanBuffers = 2;
  localparam int unsigned ScrubRams = Lanes + SpanBuffers;
  localparam int unsigned ScrubDepth = (SpanDepth > StateDepth) ? SpanDepth : StateDepth;
  localparam int unsigned ScrubAddrW = $clog2(ScrubDepth);
  localparam logic [ScrubRams-1:0][31:0] ScrubDepths = {
    {SpanBuffers{32'(SpanDepth)}}, {Lanes{32'(StateDepth)}}
  };
  localparam int unsigned SpanDataW = SpanGranules * GranuleW;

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
  logic [ScrubRams-1:0] scrub_req;
  logic [ScrubAddrW-1:0] scrub_addr;
  logic [ScrubRams-1:0] scrub_gnt;
  logic scrub_request;
  scrub_answer_t scrub_answer;
  logic span_find_valid_q;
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

  // Unit initialization
  logic init_done_d;
  logic init_done_q;

  // Buffer bookkeeping
  logic fill_buffer_q;
  logic fill_buffer_d;
  logic drain_buffer_q;
  logic [1:0] busy_q;
  logic [1:0] busy_d;
  logic buffer_free_next;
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
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (init_done_q),
      .ready_next_i      (init_done_d),
      .in_valid_i        (in_valid_i),
      .in_ready_o        (in_ready_o),
      .in_data_i         (in_data_i),
      .config_i          (config_i),
      .state_req_o       (state_req),
      .state_write_o     (state_write),
      .state_addr_o      (state_addr),
      .state_wdata_o     (state_wdata),
      .state_gnt_i       (&state_gnt),
      .state_rvalid_i    (state_rvalid[0]),
      .state_rdata_i     (state_rdata),
      .state_rpoison_i   (state_rpoison),
      .mask_read_o       (mask_read_o),
      .mask_valid_i      (mask_valid_i),
      .mask_data_i       (mask_data_i),
      .buffer_free_i     (!busy_q[fill_buffer_q]),
      .buffer_free_next_i(buffer_free_next),
      .buffer_write_o    (buffer_write),
      .buffer_addr_o     (buffer_addr),
      .buffer_wdata_o    (buffer_wdata),
      .span_valid_o      (span_valid),
      .span_ready_i      (span_ready),
      .span_o            (span),
      .span_sum_o        (span_sum),
      .span_count_o      (span_count),
      .counts_valid_o    (counts_valid),
      .counts_beam_o     (counts_beam),
      .counts_excised_o  (counts_excised),
      .counts_masked_o   (counts_masked),
      .header_o          (collect_header),
      .grain_o           (collect_grain),
      .group_o           (collect_group)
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
        .scrub_addr_i         (StateAddrW'(scrub_addr)),
        .scrub_gnt_o          (scrub_gnt[lane]),
        .error_valid_o        (state_error_valid[lane]),
        .error_uncorrectable_o(state_error_uncorrectable[lane]),
        .error_addr_o         (state_error_addr[lane])
    );
  end

  assign scrub_request = scrub_req_i && !scrub_answer_o.gnt && init_done_q && (state_level == '0)
      && !span_find_valid_q;

  // Walk every state word of every lane, then every word of both span buffers, in the cycles
  // that the collector and the drain leave free. One scrub is in flight at a time and starts only
  // with the state error queue empty and no span buffer find waiting, so every find fits.
  nsp_scrub_walk #(
      .NumRams(ScrubRams),
      .Depth  (ScrubDepth),
      .Depths (ScrubDepths),
      .Spacing(ScrubSpacing)
  ) u_scrub_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (scrub_request),
      .answer_o  (scrub_answer),
      .ram_req_o (scrub_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i (scrub_gnt)
  );

  // Register the scrub answer at the unit's edge, because the walk's grant depends on the
  // functional requests of the same cycle. The request is masked in the cycle of a registered
  // grant, which nsp_ctrl still holds, so every request is granted once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_answer_o <= '0;
    end else begin
      scrub_answer_o <= scrub_answer;
    end
  end

  // Write a zero word, a valid codeword, to every span buffer word after reset
  logic span_init_busy;
  logic span_init_done;
  logic [SpanAddrW-1:0] span_init_addr;
  // verilator lint_off UNUSEDSIGNAL
  // Both buffers have one geometry, so buffer 0 gives the walk its last address.
  logic [SpanBuffers-1:0][SpanAddrW-1:0] span_row_last;
  // verilator lint_on UNUSEDSIGNAL

  nsp_init_walk #(
      .AddrW(SpanAddrW)
  ) u_span_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .last_i(span_row_last[0]),
      .busy_o(span_init_busy),
      .done_o(span_init_done),
      .addr_o(span_init_addr)
  );

  // Span buffer scrub reads and their write-back
  typedef struct packed {
    logic                 valid;
    logic                 buffer;
    logic                 stale;
    logic [SpanAddrW-1:0] addr;
  } span_scrub_t;

  logic [SpanBuffers-1:0] filling;
  logic [SpanBuffers-1:0] draining;
  logic [SpanBuffers-1:0] port_free;
  logic [SpanBuffers-1:0] writeback_issue;
  logic [SpanBuffers-1:0] written;
  logic check_overwritten;
  logic writeback_overwritten;
  span_scrub_t span_read_q;
  span_scrub_t span_check_q;
  logic [SpanCodeW-1:0] span_code_q;
  logic [SpanDataW-1:0] span_scrub_data;
  logic [SpanGranules-1:0] span_scrub_corrected;
  logic [SpanGranules-1:0] span_scrub_uncorrectable;
  logic span_corrected;
  logic span_uncorrectable;
  logic writeback_valid_q;
  logic writeback_buffer_q;
  logic [SpanAddrW-1:0] writeback_addr_q;
  logic [SpanDataW-1:0] writeback_data_q;
  error_event_t span_find_q;
  logic span_find_push;

  for (genvar buffer = 0; buffer < SpanBuffers; buffer++) begin : gen_buffer_port
    assign filling[buffer] = buffer_write && (fill_buffer_q == 1'(buffer));
    assign draining[buffer] = drain_read && (drain_buffer_q == 1'(buffer));
    assign written[buffer] = filling[buffer] || span_init_busy;
    assign port_free[buffer] = !filling[buffer] && !draining[buffer] && !span_init_busy;

    // A write-back also needs the encoders, which a fill of the other buffer may hold
    assign writeback_issue[buffer] = writeback_valid_q && (writeback_buffer_q == 1'(buffer))
        && port_free[buffer] && !buffer_write;
    assign scrub_gnt[Lanes+buffer] = scrub_req[Lanes+buffer] && port_free[buffer]
        && !writeback_valid_q;
  end

  // Encode cleaned words and write-backs for the span buffers
  logic [SpanDataW-1:0] buffer_padded;
  assign buffer_padded = buffer_write ? SpanDataW'(buffer_wdata) : writeback_data_q;

  for (genvar granule = 0; granule < SpanGranules; granule++) begin : gen_encode
    nsp_secded_72_64_enc u_encode (
        .data_i(buffer_padded[granule*GranuleW+:GranuleW]),
        .code_o(buffer_code[granule*(GranuleW+CheckW)+:(GranuleW+CheckW)])
    );
  end

  // Two span buffers, one filling while the other drains
  for (genvar buffer = 0; buffer < SpanBuffers; buffer++) begin : gen_buffer
    logic [SpanAddrW-1:0] addr;

    always_comb begin
      if (span_init_busy) begin
        addr = span_init_addr;
      end else if (filling[buffer]) begin
        addr = buffer_addr;
      end else if (draining[buffer]) begin
        addr = drain_addr;
      end else if (writeback_issue[buffer]) begin
        addr = writeback_addr_q;
      end else begin
        addr = SpanAddrW'(scrub_addr);
      end
    end

    nsp_ram_1rw #(
        .Width(SpanCodeW),
        .Depth(SpanDepth)
    ) u_buffer (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(written[buffer] || draining[buffer] || writeback_issue[buffer]
               || scrub_gnt[Lanes+buffer]),
        .write_i(written[buffer] || writeback_issue[buffer]),
        .addr_i(addr),
        .wdata_i(span_init_busy ? '0 : buffer_code),
        .broadcast_i(span_init_busy),
        .row_last_o(span_row_last[buffer]),
        .rdata_o(buffer_rdata[buffer])
    );
  end

  // Register the scrubbed word, marking it stale when a fill reaches it after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_read_q  <= '0;
      span_check_q <= '0;
    end else begin
      span_read_q.valid <= |scrub_gnt[Lanes+:SpanBuffers];
      span_read_q.buffer <= scrub_gnt[Lanes+1];
      span_read_q.stale <= 1'b0;
      span_read_q.addr <= SpanAddrW'(scrub_addr);
      span_check_q <= span_read_q;
      span_check_q.stale <= span_init_busy
          || (filling[span_read_q.buffer] && (buffer_addr == span_read_q.addr));
    end
  end

  always_ff @(posedge clk_i) begin
    if (span_read_q.valid) begin
      span_code_q <= buffer_rdata[span_read_q.buffer];
    end
  end

  // Decode the scrubbed word
  for (genvar granule = 0; granule < SpanGranules; granule++) begin : gen_scrub_decode
    nsp_secded_72_64_dec u_decode (
        .code_i         (span_code_q[granule*(GranuleW+CheckW)+:(GranuleW+CheckW)]),
        .data_o         (span_scrub_data[granule*GranuleW+:GranuleW]),
        .syndrome_o     (),
        .corrected_o    (span_scrub_corrected[granule]),
        .uncorrectable_o(span_scrub_uncorrectable[granule])
    );
  end

  assign span_corrected = span_check_q.valid && (|span_scrub_corrected);
  assign span_uncorrectable = span_check_q.valid && (|span_scrub_uncorrectable);

  // Queue the write-back of a corrected word unless a fill has reached it since the read, and
  // cancel it when a fill reaches it before it issues
  assign check_overwritten = span_check_q.stale || span_init_busy
      || (filling[span_check_q.buffer] && (buffer_addr == span_check_q.addr));
  assign writeback_overwritten = span_init_busy
      || (filling[writeback_buffer_q] && (buffer_addr == writeback_addr_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_valid_q  <= 1'b0;
      writeback_buffer_q <= 1'b0;
      writeback_addr_q   <= '0;
    end else if (span_corrected && !span_uncorrectable && !check_overwritten) begin
      writeback_valid_q  <= 1'b1;
      writeback_buffer_q <= span_check_q.buffer;
      writeback_addr_q   <= span_check_q.addr;
    end else if ((|writeback_issue) || writeback_overwritten) begin
      writeback_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (span_corrected) begin
      writeback_data_q <= span_scrub_data;
    end
  end

  // Hold the find until the lanes leave the state error queue free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_find_valid_q <= 1'b0;
      span_find_q <= '0;
    end else if (span_corrected || span_uncorrectable) begin
      span_find_valid_q <= 1'b1;
      span_find_q <= scrub_find_event(
          span_uncorrectable,
          UnitRfi,
          DetailW'(Lanes + 32'(span_check_q.buffer)),
          GrainW'(span_check_q.addr)
      );
    end else if (span_find_push) begin
      span_find_valid_q <= 1'b0;
    end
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

  // Step the fill buffer and the busy flags, whose next state also gives the collector's ready
  always_comb begin
    fill_buffer_d = fill_buffer_q;
    busy_d = busy_q;
    if (span_valid && span_ready) begin
      fill_buffer_d = !fill_buffer_q;
      busy_d[fill_buffer_q] = 1'b1;
    end
    if (span_done) begin
      busy_d[drain_buffer_q] = 1'b0;
    end
  end

  assign buffer_free_next = !busy_d[fill_buffer_d];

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
      fill_buffer_q <= fill_buffer_d;
      busy_q <= busy_d;
      if (span_valid && span_ready) begin
        pending_span_q   <= span;
        pending_buffer_q <= fill_buffer_q;
      end
      if (mean_valid) begin
        described_q[pending_buffer_q] <= 1'b1;
        described_span_q[pending_buffer_q] <= pending_span_q;
        described_mean_q[pending_buffer_q] <= mean;
      end
      if (span_done) begin
        described_q[drain_buffer_q] <= 1'b0;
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

  // Register the end of initialization, because the done flags of every RAM otherwise reach
  // in_ready_o through one wide AND. The flag falls in the cycle after init_i, as the walks do.
  assign init_done_d = !init_i && (&state_init_done) && counters_ready_q && span_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_d;
    end
  end

  assign init_done_o = init_done_q;

  // Queue state and buffer errors for the error log
  logic state_push;
  logic state_scrub;
  logic [LaneW-1:0] scrub_lane;
  logic drain_push_ready;
  error_event_t state_event;
  error_event_t drain_event;
  logic [ErrorLevelW-1:0] drain_level;

  // A report without read data comes from a scrub read, which reaches one lane at a time
  assign state_push = |state_error_valid;
  assign span_find_push = span_find_valid_q && !state_push;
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
      state_event = scrub_find_event(
        state_error_uncorrectable[scrub_lane],
        UnitRfi,
        DetailW'(scrub_lane),
        GrainW'(state_error_addr[scrub_lane])
      );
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

  // Queue both event streams behind the port register, state events first
  nsp_rfi_events #(
      .Depth(ErrorDepth)
  ) u_events (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_valid_i(state_push || span_find_push),
      .state_ready_o(state_push_ready),
      .state_event_i(state_push ? state_event : span_find_q),
      .state_level_o(state_level),
      .drain_valid_i(drain_error),
      .drain_ready_o(drain_push_ready),
      .drain_event_i(drain_event),
      .drain_level_o(drain_level),
      .error_valid_o(error_valid_o),
      .error_ready_i(error_ready_i),
      .error_o      (error_o)
  );

  // Stop buffer reads while their errors could not be queued
  assign drain_hold   = drain_level > ErrorLevelW'(1);
  assign error_span_o = '0;

  // Check bookkeeping and the error queues
  `NSP_ASSERT(LanesInStep, state_rvalid == {Lanes{state_rvalid[0]}})
  `NSP_ASSERT(StateErrorsFit, state_push || span_find_push |-> state_push_ready)
  `NSP_ASSERT(OneScrubLane, state_push && state_scrub |-> $onehot(state_error_valid))
  `NSP_ASSERT(DrainErrorsFit, drain_error |-> drain_push_ready)
  `NSP_ASSERT(CountsNotOverrun, counts_valid |-> !counts_pending_q || update_read_q)
  `NSP_ASSERT(FillNeverDrains, buffer_write |-> !(busy_q[fill_buffer_q]))

  // Check the span buffer scrub
  `NSP_ASSERT(OneSpanScrubInFlight, span_read_q.valid |-> !span_check_q.valid && !span_find_valid_q)
  `NSP_ASSERT(SpanFindNotOverrun, span_corrected || span_uncorrectable |-> !span_find_valid_q)
  `NSP_ASSERT(SpanScrubAfterInit, (|scrub_gnt[Lanes+:SpanBuffers]) |-> span_init_done)

`ifndef SYNTHESIS
  // Check that no write-back lands on a word written after its scrub read
  typedef longint unsigned cycle_t;

  cycle_t cycle_q;
  cycle_t read_cycle_q[1:2];
  cycle_t writeback_read_cycle_q;
  cycle_t init_cycle;
  cycle_t last_fill_cycle[cycle_t];

  function automatic cycle_t word_key(int unsigned buffer, logic [SpanAddrW-1:0] addr);
    return (cycle_t'(buffer) << 32) | cycle_t'(addr);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      read_cycle_q[1] <= cycle_q;
      read_cycle_q[2] <= read_cycle_q[1];
      if (span_corrected) begin
        writeback_read_cycle_q <= read_cycle_q[2];
      end
    end
  end

  // Record fills and initialization. The table is simulation-only and updated in place.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      last_fill_cycle.delete();
      init_cycle = '0;
    end else begin
      for (int unsigned buffer = 0; buffer < SpanBuffers; buffer++) begin
        if (writeback_issue[buffer]) begin
          SpanWritebackNotStale :
          assert (!last_fill_cycle.exists(
              word_key(buffer, writeback_addr_q)
          ) || last_fill_cycle[word_key(
              buffer, writeback_addr_q
          )] < writeback_read_cycle_q)
          else
            $error(
                "write-back to span buffer %0d word %0d after a newer fill",
                buffer,
                writeback_addr_q
            );
          SpanWritebackAfterInit :
          assert (init_cycle < writeback_read_cycle_q)
          else $error("write-back to span buffer %0d from a read before initialization", buffer);
        end
        if (filling[buffer]) begin
          last_fill_cycle[word_key(buffer, buffer_addr)] = cycle_q;
        end
      end
      if (span_init_busy) begin
        init_cycle = cycle_q;
      end
    end
  end
  /* verilator lint_on BLKSEQ */
`endif

endmodule
