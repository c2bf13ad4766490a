// Boxcar search

`include "nsp_assert.svh"

module nsp_boxcar
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_boxcar_pkg::*;
#(
    parameter int unsigned RowDepth   = 256,
    parameter int unsigned OutDepth   = 48,
    parameter int unsigned WriteDepth = 32,
    parameter int unsigned EventDepth = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Record SRAM initialization
    input  logic init_i,
    output logic init_done_o,

    input config_t [NumEpochs-1:0] config_i,

    // Rows from the far engine
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  row_beat_t in_data_i,

    // Hits to the cluster unit
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output hit_beat_t out_data_o,

    // Memory client
    output logic                mem_req_valid_o,
    input  logic                mem_req_ready_i,
    output mem_request_t        mem_req_o,
    output logic                mem_write_valid_o,
    input  logic                mem_write_ready_i,
    output mem_write_t          mem_write_o,
    input  logic                mem_read_valid_i,
    output logic                mem_read_ready_o,
    input  mem_read_t           mem_read_i,
    input  logic                mem_response_valid_i,
    input  mem_write_response_t mem_response_i,

    // Items retired with every write answered, for the far engine's layout barrier
    output logic [RetireCountW-1:0] retired_o,

    // Counter reads
    input counter_read_t counter_read_i,
    output logic [31:0] counter_data_o,

    // Patrol scrub
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o,

    // Error events
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o
);

  localparam int unsigned HeaderDepth = 8;
  localparam int unsigned OutLevelW = $clog2(OutDepth + 1);
  localparam int unsigned WriteLevelW = $clog2(WriteDepth + 1);
  localparam int unsigned EventLevelW = $clog2(EventDepth + 1);
  localparam int unsigned PendingW = 12;
  localparam int unsigned RowsW = $clog2(RowsInFlightMax + 2);

  // Item table
  logic [ItemSlots-1:0] busy_q;
  logic [ItemSlots-1:0] done_q;
  logic [ItemSlots-1:0][PendingW-1:0] pending_q;
  logic [ItemSlots-1:0][ItemSlots-1:0] wait_q;
  item_t [ItemSlots-1:0] items_q;
  logic [ItemSlots-1:0] free;
  logic [ItemSlotW-1:0] free_slot;
  logic slot_available;

  // Input
  logic is_header;
  logic header_only;
  logic header_accept;
  logic row_accept;
  logic read_item_ready;
  logic gather_item_ready;
  logic header_fifo_ready;
  logic row_fifo_ready;
  item_t new_item;
  logic prime_item;
  logic [MaxBeams-1:0] settling_q;
  // The boxcar reads only its own fields of the epoch configuration
  /* verilator lint_off UNUSEDSIGNAL */
  config_t [NumEpochs-1:0] config_q;
  config_t epoch_config;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the input handshake, closed until the record SRAM holds valid codewords
  logic in_valid;
  logic in_ready;
  logic input_ready;
  logic input_valid;
  logic input_free_next;
  logic in_ready_q;
  logic init_done_next;
  row_beat_t in_data;

  assign input_valid = in_valid_i && init_done_o;

  nsp_skid_buffer #(
      .Width($bits(row_beat_t))
  ) u_input (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(input_valid),
      .in_ready_o(input_ready),
      .in_data_i(in_data_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o(in_data)
  );

  // Register in_ready_o from the skid buffer's next state and the next end of initialization,
  // because the skid flag also selects every bit of the buffer's output and the end of
  // initialization is an AND over every record lane. The skid register is free in the next cycle
  // when its output moves on or when it is free now and takes nothing.
  assign input_free_next = in_ready || !in_valid || (input_ready && !input_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= input_free_next && init_done_next;
    end
  end

  assign in_ready_o = in_ready_q;

  assign is_header = in_data.is_header;
  assign header_only = in_data.last;
  // Register every epoch's configuration so that the item set-up starts at a flop. An epoch's
  // configuration is committed long before its first item reaches the boxcar, so the cycle of
  // delay is never seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q <= {NumEpochs{ConfigReset}};
    end else begin
      config_q <= config_i;
    end
  end

  assign epoch_config = config_q[in_data.header.epoch];

  always_comb begin
    slot_available = 1'b0;
    free_slot = '0;
    for (int slot = ItemSlots - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        slot_available = 1'b1;
        free_slot = ItemSlotW'(slot);
      end
    end
  end

  // Count the item's grains since the prime start. Grains wrap at 2^32, so a difference of 2^31
  // or more puts the item before the prime start, where it counts as 0 and reads no history.
  logic [GrainW-1:0] since_prime;
  assign since_prime = in_data.header.grain - in_data.header.prime_start;

  // Look up the item's settings by its epoch
  always_comb begin
    logic [SettleW-1:0] rfi_settle;
    logic [SettleStartW-1:0] rfi_span;
    new_item = '0;
    new_item.header = in_data.header;
    new_item.before_prime = since_prime[GrainW-1];
    new_item.elapsed = new_item.before_prime ? '0 : since_prime;
    new_item.header_only = header_only;
    new_item.slot = free_slot;
    new_item.threshold = epoch_config.cand_threshold;
    new_item.min_count = epoch_config.min_count;
    new_item.variance_seed = epoch_config.noise_var_seed;
    new_item.mean_seed = epoch_config.noise_mean_seed;
    new_item.noise_shift = (epoch_config.noise_shift > 8'(AverageShiftMax)) ?
        AverageShiftW'(AverageShiftMax) : epoch_config.noise_shift[AverageShiftW-1:0];
    new_item.settling = prime_item ? in_data.header.state == BeamPrime :
        settling_q[in_data.header.beam];
    rfi_settle = (epoch_config.rfi_settle > SettleW'(SettleMax)) ? SettleW'(SettleMax) :
        epoch_config.rfi_settle;
    rfi_span = (rfi_settle == '0) ? '0 : SettleStartW'(1) << rfi_settle;
    new_item.settle_start = (SettleStartW'(32) << in_data.header.level) - SettleStartW'(1) +
        rfi_span;
    new_item.noise_settle = (epoch_config.noise_settle > SettleW'(SettleMax)) ?
        SettleW'(SettleMax) : epoch_config.noise_settle;
    new_item.settle_samples = new_item.settling ?
        ElapsedW'(rfi_span) << (2'd3 - in_data.header.level) : '0;
    // Memory requests count beats from DATA_BASE, so every address adds the beam's region base.
    new_item.region = BeatAddrW'(in_data.header.beam)
        * BeatAddrW'(epoch_config.beam_stride >> $clog2(BeatBytes));
    new_item.block = Layout[epoch_config.delay_log2][in_data.header.level];
    new_item.record_base = RecordAddrW'(in_data.header.beam) <<
        (epoch_config.delay_log2 - ((in_data.header.level == '0) ? 4'd0 : 4'd1));
    new_item.first_row = (in_data.header.level == '0) ? '0 :
        RowW'((32'(1) << epoch_config.delay_log2) >> 1);
  end

  // Remember per beam whether its history began in PRIME, which settles the noise estimate, or
  // in REJOIN, which keeps it. The beam may reach RUN before the estimate has settled.
  assign prime_item = in_data.header.grain == in_data.header.prime_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settling_q <= '0;
    end else if (header_accept && !header_only && prime_item) begin
      settling_q[in_data.header.beam] <= in_data.header.state == BeamPrime;
    end
  end

  // Refuse input until the record SRAM holds valid codewords
  logic running;
  assign running = init_done_o;

  assign header_accept = running && in_valid && is_header && gather_item_ready &&
      header_fifo_ready && (header_only || (slot_available && read_item_ready));
  assign row_accept = running && in_valid && !is_header && row_fifo_ready;
  assign in_ready = is_header ? header_accept : row_accept;

  // Queue items for the reads, the gather and the output
  logic read_queue_valid;
  item_t read_queue_item;
  logic read_queue_pop;
  logic read_start_ready;
  logic gather_queue_valid;
  item_t gather_queue_item;
  logic gather_queue_pop;
  logic header_queue_valid;
  item_header_t header_queue;
  logic header_queue_pop;

  nsp_fifo_sync #(
      .Width($bits(item_t)),
      .Depth(ItemSlots)
  ) u_read_items (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(header_accept && !header_only),
      .in_ready_o(read_item_ready),
      .in_data_i(new_item),
      .out_valid_o(read_queue_valid),
      .out_ready_i(read_queue_pop),
      .out_data_o(read_queue_item),
      .level_o()
  );

  nsp_fifo_sync #(
      .Width($bits(item_t)),
      .Depth(HeaderDepth)
  ) u_gather_items (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(header_accept),
      .in_ready_o(gather_item_ready),
      .in_data_i(new_item),
      .out_valid_o(gather_queue_valid),
      .out_ready_i(gather_queue_pop),
      .out_data_o(gather_queue_item),
      .level_o()
  );

  nsp_fifo_sync #(
      .Width($bits(item_header_t)),
      .Depth(HeaderDepth)
  ) u_headers (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(header_accept),
      .in_ready_o(header_fifo_ready),
      .in_data_i(in_data.header),
      .out_valid_o(header_queue_valid),
      .out_ready_i(header_queue_pop),
      .out_data_o(header_queue),
      .level_o()
  );

  logic row_valid;
  logic row_ready;
  row_beat_t row_beat;

  nsp_fifo_sync #(
      .Width($bits(row_beat_t)),
      .Depth(RowDepth)
  ) u_rows (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(row_accept),
      .in_ready_o(row_fifo_ready),
      .in_data_i(in_data),
      .out_valid_o(row_valid),
      .out_ready_i(row_ready),
      .out_data_o(row_beat),
      .level_o()
  );

  // Start an item's reads once older items of its beam and level have their writes acknowledged
  assign read_queue_pop = read_queue_valid && read_start_ready &&
      wait_q[read_queue_item.slot] == '0;

  // History reads
  logic read_req_valid;
  logic read_req_ready;
  mem_request_t read_req;
  logic [NumKinds-1:0] beat_valid;
  logic [NumKinds-1:0] beat_pop;
  logic [NumKinds-1:0][BeatDataW-1:0] beat_data;
  logic [NumKinds-1:0] beat_poison;

  nsp_boxcar_read u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .item_valid_i(read_queue_valid && wait_q[read_queue_item.slot] == '0),
      .item_ready_o(read_start_ready),
      .item_i(read_queue_item),
      .req_valid_o(read_req_valid),
      .req_ready_i(read_req_ready),
      .req_o(read_req),
      .read_valid_i(mem_read_valid_i),
      .read_ready_o(mem_read_ready_o),
      .read_i(mem_read_i),
      .beat_valid_o(beat_valid),
      .beat_pop_i(beat_pop),
      .beat_data_o(beat_data),
      .beat_poison_o(beat_poison)
  );

  // Row gather
  logic rows_room;
  logic record_read_valid;
  logic record_read_ready;
  logic [RecordAddrW-1:0] record_read_addr;
  // Record reads are tagged with the beam, grain and level of their item
  /* verilator lint_off UNUSEDSIGNAL */
  item_header_t record_read_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic record_valid;
  record_t record;
  logic record_poison;
  logic gather_valid;
  logic gather_ready;
  logic gather_marker;
  item_t gather_item;
  row_context_t gather_row;

  nsp_boxcar_gather u_gather (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .item_valid_i(gather_queue_valid),
      .item_ready_o(gather_queue_pop),
      .item_i(gather_queue_item),
      .row_valid_i(row_valid),
      .row_ready_o(row_ready),
      .row_i(row_beat),
      .beat_valid_i(beat_valid),
      .beat_pop_o(beat_pop),
      .beat_data_i(beat_data),
      .beat_poison_i(beat_poison),
      .rows_room_i(rows_room),
      .record_valid_o(record_read_valid),
      .record_ready_i(record_read_ready),
      .record_addr_o(record_read_addr),
      .record_header_o(record_read_header),
      .record_valid_i(record_valid),
      .record_i(record),
      .record_poison_i(record_poison),
      .out_valid_o(gather_valid),
      .out_ready_i(gather_ready),
      .out_marker_o(gather_marker),
      .out_item_o(gather_item),
      .out_row_o(gather_row)
  );

  // Window gains on four shared roots
  logic gain_valid;
  logic gain_ready;
  logic gain_marker;
  item_t gain_item;
  row_context_t gain_row;
  row_gains_t gain_gains;

  nsp_boxcar_gain u_gain (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(gather_valid),
      .in_ready_o(gather_ready),
      .in_marker_i(gather_marker),
      .in_item_i(gather_item),
      .in_row_i(gather_row),
      .out_valid_o(gain_valid),
      .out_ready_i(gain_ready),
      .out_marker_o(gain_marker),
      .out_item_o(gain_item),
      .out_row_o(gain_row),
      .out_gains_o(gain_gains)
  );

  // Search pipeline
  logic allow;
  logic [5:0] samples_in_flight;
  logic [5:0] rows_in_flight;
  logic event_valid;
  logic event_marker;
  logic event_header_only;
  // Markers find their header in the header queue, so the slot is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ItemSlotW-1:0] event_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic event_hit;
  logic event_end;
  logic [RowW-1:0] event_row;
  logic [LevelSampleW-1:0] event_sample;
  logic [WidthIndexW-1:0] event_width;
  logic [SnrW-1:0] event_snr;
  logic result_valid;
  row_result_t result;
  logic [3:0] result_misses;
  logic result_restart;

  nsp_boxcar_core u_core (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(gain_valid),
      .in_ready_o(gain_ready),
      .in_marker_i(gain_marker),
      .in_item_i(gain_item),
      .in_row_i(gain_row),
      .in_gains_i(gain_gains),
      .allow_i(allow),
      .samples_in_flight_o(samples_in_flight),
      .rows_in_flight_o(rows_in_flight),
      .event_valid_o(event_valid),
      .event_marker_o(event_marker),
      .event_header_only_o(event_header_only),
      .event_slot_o(event_slot),
      .event_hit_o(event_hit),
      .event_end_o(event_end),
      .event_row_o(event_row),
      .event_sample_o(event_sample),
      .event_width_o(event_width),
      .event_snr_o(event_snr),
      .result_valid_o(result_valid),
      .result_o(result),
      .result_misses_o(result_misses),
      .result_restart_o(result_restart)
  );

  // State records on chip
  logic record_write;
  logic record_error_valid;
  logic record_error_ready;
  error_event_t record_error;
  logic [EventSpanW-1:0] record_error_span;
  // Records, counters and events take only the beam, grain, first row and record base of the item
  /* verilator lint_off UNUSEDSIGNAL */
  item_t result_item;
  /* verilator lint_on UNUSEDSIGNAL */

  assign record_write = result_valid;

  nsp_boxcar_record u_record (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(init_done_o),
      .init_done_next_o(init_done_next),
      .read_valid_i(record_read_valid),
      .read_ready_o(record_read_ready),
      .read_level_i(record_read_header.level),
      .read_addr_i(record_read_addr),
      .read_beam_i(record_read_header.beam),
      .read_grain_i(record_read_header.grain),
      .read_row_i(row_beat.row),
      .read_valid_o(record_valid),
      .read_record_o(record),
      .read_poison_o(record_poison),
      .write_valid_i(record_write),
      .write_level_i(result.level),
      .write_addr_i(result_item.record_base + RecordAddrW'(result.index)),
      .write_record_i(result.record),
      .scrub_req_i(scrub_req_i),
      .scrub_answer_o(scrub_answer_o),
      .error_valid_o(record_error_valid),
      .error_ready_i(record_error_ready),
      .error_o(record_error),
      .error_span_o(record_error_span)
  );

  // Bound the rows between a record read and its write, so that a read never overtakes the write
  // of the same row by the previous item of its beam and level
  logic [RowsW-1:0] rows_q;
  logic record_issue;
  assign record_issue = record_read_valid && record_read_ready;
  assign rows_room = rows_q < RowsW'(RowsInFlightMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else begin
      rows_q <= rows_q + RowsW'(record_issue) - RowsW'(record_write);
    end
  end

  // History writes
  logic request_out_valid;
  logic write_req_valid;
  logic write_req_ready;
  mem_request_t write_req;
  logic [NumWriteKinds-1:0][WriteLevelW-1:0] write_level;
  logic push_valid;
  logic [ItemSlotW-1:0] push_slot;
  logic [1:0] push_beats;
  logic done_valid;
  logic ack_valid;
  logic [ItemSlotW-1:0] ack_slot;
  logic [BurstW-1:0] ack_beats;

  nsp_boxcar_write #(
      .Depth(WriteDepth)
  ) u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .item_valid_i(header_accept && !header_only),
      .item_slot_i(free_slot),
      .item_i(new_item),
      .result_valid_i(result_valid),
      .result_i(result),
      .items_i(items_q),
      .level_o(write_level),
      .push_valid_o(push_valid),
      .push_slot_o(push_slot),
      .push_beats_o(push_beats),
      .done_valid_o(done_valid),
      .ack_valid_o(ack_valid),
      .ack_slot_o(ack_slot),
      .ack_beats_o(ack_beats),
      .req_valid_o(write_req_valid),
      .req_ready_i(write_req_ready),
      .req_o(write_req),
      .write_valid_o(mem_write_valid_o),
      .write_ready_i(mem_write_ready_i),
      .write_o(mem_write_o),
      .released_i(request_out_valid && mem_req_ready_i && mem_req_o.write),
      .response_valid_i(mem_response_valid_i)
  );

  // Write responses carry no information the boxcar acts on; nsp_mem reports errors
  logic unused_response;
  assign unused_response = mem_response_i.okay;

  // Share the request port, writes first, and register the request
  mem_request_t request;
  logic request_valid;
  logic request_ready;

  assign request = write_req_valid ? write_req : read_req;
  assign request_valid = write_req_valid || read_req_valid;
  assign write_req_ready = request_ready;
  assign read_req_ready = request_ready && !write_req_valid;

  nsp_skid_buffer #(
      .Width($bits(mem_request_t))
  ) u_request (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(request_valid),
      .in_ready_o(request_ready),
      .in_data_i(request),
      .out_valid_o(request_out_valid),
      .out_ready_i(mem_req_ready_i),
      .out_data_o(mem_req_o)
  );

  // Drive mem_req_valid_o from a copy of the skid buffer's output flag, whose own fanout enables
  // every bit of the request register. The copy is loaded from the skid buffer's next state and
  // drives nothing but the port. The output stays valid while it waits for mem_req_ready_i, and
  // otherwise takes the skid register or the offered request.
  logic mem_req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_req_valid_q <= 1'b0;
    end else begin
      mem_req_valid_q <= (request_out_valid && !mem_req_ready_i) || !request_ready || request_valid;
    end
  end

  assign mem_req_valid_o = mem_req_valid_q;

  // Update the item table
  always_comb begin
    for (int unsigned slot = 0; slot < ItemSlots; slot++) begin
      free[slot] = busy_q[slot] && done_q[slot] && pending_q[slot] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
      pending_q <= '0;
      wait_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < ItemSlots; slot++) begin
        pending_q[slot] <= pending_q[slot]
            + ((push_valid && push_slot == ItemSlotW'(slot)) ? PendingW'(push_beats) : '0)
            - ((ack_valid && ack_slot == ItemSlotW'(slot)) ? PendingW'(ack_beats) : '0);
        if (done_valid && push_slot == ItemSlotW'(slot)) begin
          done_q[slot] <= 1'b1;
        end
        if (free[slot]) begin
          busy_q[slot] <= 1'b0;
          done_q[slot] <= 1'b0;
        end
        wait_q[slot] <= wait_q[slot] & ~free;
      end
      if (header_accept && !header_only) begin
        busy_q[free_slot] <= 1'b1;
        done_q[free_slot] <= 1'b0;
        for (int unsigned slot = 0; slot < ItemSlots; slot++) begin
          wait_q[free_slot][slot] <= busy_q[slot] && !free[slot] &&
              items_q[slot].header.beam == in_data.header.beam &&
              items_q[slot].header.level == in_data.header.level;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_accept && !header_only) begin
      items_q[free_slot] <= new_item;
    end
  end

  // Count the items retired. A slot is freed once its last row is done and every write of it has
  // its response, and its reads were all taken before its rows.
  logic [RetireCountW-1:0] retired_q;
  logic [RetireCountW-1:0] freed;

  always_comb begin
    freed = '0;
    for (int unsigned slot = 0; slot < ItemSlots; slot++) begin
      freed = freed + RetireCountW'(free[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      retired_q <= retired_q + freed;
    end
  end

  assign retired_o = retired_q;

  // Gate the pipeline on room for everything it may still produce
  logic [  OutLevelW-1:0] out_level;
  logic [EventLevelW-1:0] event_level;
  always_comb begin
    allow = 32'(out_level) + 32'(samples_in_flight) + 3 <= OutDepth;
    allow = allow && 32'(event_level) + 32'(rows_in_flight) + 1 <= EventDepth;
    for (int unsigned kind = 0; kind < NumWriteKinds; kind++) begin
      allow = allow && 32'(write_level[kind]) + 32'(rows_in_flight) + 1 <= WriteDepth;
    end
  end

  // Hold back one beat so the item's final beat can carry last
  logic held_valid_q;
  logic held_final_q;
  hit_beat_t held_q;
  logic out_push;
  hit_beat_t out_beat;
  hit_beat_t hit_beat;

  always_comb begin
    hit_beat = '0;
    hit_beat.row = event_row;
    hit_beat.sample = event_sample;
    hit_beat.width = event_width;
    hit_beat.snr = event_snr;
    out_push = 1'b0;
    out_beat = held_q;
    if (held_valid_q && held_final_q) begin
      out_push = 1'b1;
      out_beat.last = 1'b1;
    end else if (event_valid && !event_marker && (event_hit || event_end)) begin
      out_push = 1'b1;
      out_beat.last = event_end && !event_hit;
    end
  end
  assign header_queue_pop = event_valid && event_marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_final_q <= 1'b0;
    end else begin
      if (held_valid_q && held_final_q) begin
        held_valid_q <= 1'b0;
        held_final_q <= 1'b0;
      end
      if (event_valid && event_marker) begin
        held_valid_q <= 1'b1;
        held_final_q <= event_header_only;
      end else if (event_valid && event_hit) begin
        held_valid_q <= 1'b1;
        held_final_q <= event_end;
      end else if (event_valid && event_end) begin
        held_valid_q <= 1'b0;
        held_final_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_valid && event_marker) begin
      held_q <= '0;
      held_q.is_header <= 1'b1;
      held_q.header <= header_queue;
    end else if (event_valid && event_hit) begin
      held_q <= hit_beat;
    end
  end

  logic out_queue_valid;

  nsp_fifo_sync #(
      .Width($bits(hit_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(out_push),
      .in_ready_o(),
      .in_data_i(out_beat),
      .out_valid_o(out_queue_valid),
      .out_ready_i(out_ready_i),
      .out_data_o(out_data_o),
      .level_o(out_level)
  );

  // Drive out_valid_o from a flop of its own, because the queue's output flag also enables every
  // bit of its output registers. The copy repeats the queue's rule for its head and drives nothing
  // but the port. A queue in flops has a valid head whenever it holds a hit. A queue in RAM moves
  // its entries to the head through a read in flight and a spare register, and reads its RAM
  // while at most one of the three is full after the cycle's take.
  localparam bit OutInRam = $bits(hit_beat_t) * OutDepth > nsp_ram_pkg::FlopLimit;

  logic out_valid_q;
  logic out_take;

  assign out_take = out_queue_valid && out_ready_i;
  assign out_valid_o = out_valid_q;

  if (OutInRam) begin : gen_out_ram
    logic spare_valid_q;
    logic read_pending_q;
    logic [OutLevelW-1:0] stored;
    logic [1:0] fill_next;
    logic head_load;
    logic ram_read;

    // Take the entries still in the RAM from the level
    assign stored = out_level - OutLevelW'(out_queue_valid) - OutLevelW'(spare_valid_q)
        - OutLevelW'(read_pending_q);
    assign fill_next = 2'(out_queue_valid) + 2'(spare_valid_q) + 2'(read_pending_q) - 2'(out_take);
    assign ram_read = (stored != '0) && (fill_next <= 2'd1);
    assign head_load = out_take || !out_queue_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
        spare_valid_q <= 1'b0;
        read_pending_q <= 1'b0;
      end else begin
        out_valid_q <= !head_load || spare_valid_q || read_pending_q;
        read_pending_q <= ram_read;
        if (head_load) begin
          spare_valid_q <= spare_valid_q && read_pending_q;
        end else if (!spare_valid_q) begin
          spare_valid_q <= read_pending_q;
        end
      end
    end
  end else begin : gen_out_flops
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= out_push || out_level > OutLevelW'(1)
            || (out_level == OutLevelW'(1) && !out_ready_i);
      end
    end
  end

  // Count windows not searched, per beam
  assign result_item = items_q[result.slot];

  nsp_boxcar_counter u_counter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .update_valid_i(result_valid && result_misses != '0),
      .update_beam_i(result_item.header.beam),
      .update_amount_i(result_misses),
      .counter_read_i(counter_read_i),
      .counter_data_o(counter_data_o)
  );

  // Report rows whose wide windows are withheld after a lost prefix
  error_event_t restart_event;
  error_event_t restart_queued;
  logic restart_valid;
  logic restart_ready;

  always_comb begin
    restart_event = '0;
    restart_event.kind = ErrPrefixRestart;
    restart_event.unit = UnitBoxcar;
    restart_event.beam = result_item.header.beam;
    restart_event.grain = result_item.header.grain;
    restart_event.detail = DetailW'(result_item.first_row) + DetailW'(result.index);
  end

  nsp_fifo_sync #(
      .Width($bits(error_event_t)),
      .Depth(EventDepth)
  ) u_events (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(result_valid && result_restart),
      .in_ready_o(),
      .in_data_i(restart_event),
      .out_valid_o(restart_valid),
      .out_ready_i(restart_ready),
      .out_data_o(restart_queued),
      .level_o(event_level)
  );

  // Merge the SRAM's events ahead of the restarts and register them with their spans. A restart
  // event covers its own item, because the row reports one in every item that it withholds.
  logic event_ready;
  error_event_t merged_event;
  logic [EventSpanW-1:0] merged_span;

  assign record_error_ready = event_ready;
  assign restart_ready = event_ready && !record_error_valid;
  assign merged_event = record_error_valid ? record_error : restart_queued;
  assign merged_span = record_error_valid ? record_error_span : '0;

  logic merged_valid;
  logic error_skid_valid;

  assign merged_valid = record_error_valid || restart_valid;

  nsp_skid_buffer #(
      .Width(EventSpanW + $bits(error_event_t))
  ) u_error (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(merged_valid),
      .in_ready_o(event_ready),
      .in_data_i({merged_span, merged_event}),
      .out_valid_o(error_skid_valid),
      .out_ready_i(error_ready_i),
      .out_data_o({error_span_o, error_o})
  );

  // Drive error_valid_o from a copy of the skid buffer's output flag, loaded as the request's is
  logic error_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= (error_skid_valid && !error_ready_i) || !event_ready || merged_valid;
    end
  end

  assign error_valid_o = error_valid_q;

  `NSP_ASSERT(OutRoom, out_push |-> out_level < OutLevelW'(OutDepth))
  `NSP_ASSERT(EventRoom, result_valid && result_restart |-> event_level < EventLevelW'(EventDepth))
  `NSP_ASSERT(HeaderForMarker, event_valid && event_marker |-> header_queue_valid)
  `NSP_ASSERT(HitAfterHeader, event_valid && event_hit |-> held_valid_q)
  `NSP_ASSERT(OutputStable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `NSP_ASSERT(ItemLongerThanRecordWindow,
              header_accept && !header_only |-> new_item.block.rows > OffsetW'(RowsInFlightMax))
  `NSP_ASSERT(PendingNoUnderflow, ack_valid |-> pending_q[ack_slot] >= PendingW'(ack_beats))
  `NSP_ASSERT(InputReadyMatchesSkid, in_ready_o == (input_ready && init_done_o))
  `NSP_ASSERT(OutValidMatchesQueue, out_valid_o == out_queue_valid)
  `NSP_ASSERT(RequestValidMatchesSkid, mem_req_valid_o == request_out_valid)
  `NSP_ASSERT(ErrorValidMatchesSkid, error_valid_o == error_skid_valid)
  `NSP_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `NSP_ASSERT_KNOWN(MemRequestValidKnown, mem_req_valid_o)
  `NSP_ASSERT_KNOWN(ErrorValidKnown, error_valid_o)


`ifndef SYNTHESIS
  // Track the level of the hits on the output for the cover points
  logic hit_take;
  logic [LevelW-1:0] cover_level_q;

  assign hit_take = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_level_q <= '0;
    end else if (hit_take && out_data_o.is_header) begin
      cover_level_q <= out_data_o.header.level;
    end
  end

  // Hit every width at every level
  `NSP_COVER(CoverLevel0Width1, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(0))
  `NSP_COVER(CoverLevel0Width2, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(1))
  `NSP_COVER(CoverLevel0Width4, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(2))
  `NSP_COVER(CoverLevel0Width8, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(3))
  `NSP_COVER(CoverLevel0Width16, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(4))
  `NSP_COVER(CoverLevel0Width32, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(5))
  `NSP_COVER(CoverLevel0Width64, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(6))
  `NSP_COVER(CoverLevel0Width128, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(7))
  `NSP_COVER(CoverLevel0Width256, hit_take && !out_data_o.is_header && cover_level_q == 2'd0
             && out_data_o.width == WidthIndexW'(8))
  `NSP_COVER(CoverLevel1Width1, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(0))
  `NSP_COVER(CoverLevel1Width2, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(1))
  `NSP_COVER(CoverLevel1Width4, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(2))
  `NSP_COVER(CoverLevel1Width8, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(3))
  `NSP_COVER(CoverLevel1Width16, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(4))
  `NSP_COVER(CoverLevel1Width32, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(5))
  `NSP_COVER(CoverLevel1Width64, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(6))
  `NSP_COVER(CoverLevel1Width128, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(7))
  `NSP_COVER(CoverLevel1Width256, hit_take && !out_data_o.is_header && cover_level_q == 2'd1
             && out_data_o.width == WidthIndexW'(8))
  `NSP_COVER(CoverLevel2Width1, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(0))
  `NSP_COVER(CoverLevel2Width2, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(1))
  `NSP_COVER(CoverLevel2Width4, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(2))
  `NSP_COVER(CoverLevel2Width8, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(3))
  `NSP_COVER(CoverLevel2Width16, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(4))
  `NSP_COVER(CoverLevel2Width32, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(5))
  `NSP_COVER(CoverLevel2Width64, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(6))
  `NSP_COVER(CoverLevel2Width128, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(7))
  `NSP_COVER(CoverLevel2Width256, hit_take && !out_data_o.is_header && cover_level_q == 2'd2
             && out_data_o.width == WidthIndexW'(8))
`endif

endmodule
