// Packet ingest

`include "nsp_assert.svh"

module nsp_ingest
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_ingest_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Packet input
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [AxisDataW-1:0] s_axis_tdata_i,
    input  logic                 s_axis_tlast_i,

    // Configuration, epoch and initialization
    input config_t config_i,
    input logic [EpochW-1:0] epoch_i,
    input logic [31:0] flush_cycles_i,
    input logic [15:0] frame_grains_i,
    input logic init_i,
    output logic init_done_o,

    // Beam state lookup, and the end of the beam states' reaction to a confirmed jump
    output beam_query_t beam_query_o,
    input  beam_reply_t beam_reply_i,
    input  logic        jump_taken_i,

    // Tile stream
    output logic       tile_valid_o,
    input  logic       tile_ready_i,
    output tile_beat_t tile_o,

    // Error events, each with the further grains it covers
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o,
    output logic         [          31:0] error_lost_o,

    // Patrol scrub of the payload store
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o,

    // Counter reads
    input counter_read_t counter_read_i,
    output logic [CounterW-1:0] counter_data_o,

    // Issue pulses, the oldest item not yet issued, grain count and frame boundaries
    output epoch_pulse_t issue_o,
    output epoch_pulse_t pending_o,
    output logic [GrainW-1:0] pending_grain_o,
    output logic [GrainW-1:0] grain_o,
    output logic frame_tick_o,

    // Arrival status of each beam span
    output logic              span_valid_o,
    output logic [ BeamW-1:0] span_beam_o,
    output logic [GrainW-1:0] span_grain_o,
    output logic              span_missing_o,
    output logic              span_complete_o
);

  localparam int unsigned RecordDepth = 4;
  localparam int unsigned PendingW = $clog2(RecordDepth + 1);
  localparam int unsigned CountSources = 4;
  localparam int unsigned EventSources = 5;

  // Parser
  logic start_ready;
  logic buffer_take;
  logic write_valid;
  logic write_half;
  logic [PayloadAddrW-1:0] write_addr;
  logic [AxisDataW-1:0] write_data;
  logic record_valid;
  packet_record_t record;

  // Window
  logic record_pop;
  logic window_free_valid;
  logic [BufferW-1:0] window_free_buffer;
  logic tile_valid;
  logic tile_ready;
  tile_t tile;
  logic release_idle;
  logic jump_wait;

  // Release and store
  logic desc_valid;
  logic desc_ready;
  descriptor_t desc;
  logic read_valid;
  logic read_ready;
  logic [PayloadAddrW-1:0] read_addr;
  logic data_valid;
  logic data_ready;
  half_data_t [1:0] data;
  logic output_free_valid;
  logic [BufferW-1:0] output_free_buffer;

  // Frame counter
  logic frame_start;
  logic [GrainW-1:0] frame_grain;
  logic [2:0] frame_step;
  logic frame_ready;

  // Counters and events
  logic [CountSources-1:0] count_valid;
  logic [CountSources-1:0] count_ready;
  count_event_t [CountSources-1:0] count;
  logic [EventSources-1:0] event_valid;
  error_event_t [EventSources-1:0] events;
  logic [EventSources-1:0][EventSpanW-1:0] event_spans;
  logic events_empty;

  // Buffer pool and readiness
  logic store_init_done;
  logic counters_init_done;
  logic init_done_d;
  logic held_q;
  logic [BufferCount-1:0] free_q;
  logic [BufferCount-1:0] freed;
  logic alloc_valid_q;
  logic [BufferW-1:0] alloc_buffer_q;
  logic [BufferW-1:0] pick;
  logic refill;
  logic [PendingW-1:0] pending_q;

  // Start packets only after initialization, with a buffer and a record slot. The start decision
  // reads an inverted copy of the done flag, so that the port's flop drives nothing else and
  // synthesis cannot merge the two.
  assign init_done_d = store_init_done && counters_init_done && !init_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_o <= 1'b0;
      held_q <= 1'b1;
    end else begin
      init_done_o <= init_done_d;
      held_q <= !init_done_d;
    end
  end

  assign start_ready = !held_q && alloc_valid_q && (pending_q < PendingW'(RecordDepth));

  // Allocate the lowest free buffer
  always_comb begin
    pick = '0;
    for (int buffer = BufferCount - 1; buffer >= 0; buffer--) begin
      if (free_q[buffer]) begin
        pick = BufferW'(buffer);
      end
    end
  end

  always_comb begin
    freed = '0;
    if (window_free_valid) begin
      freed[window_free_buffer] = 1'b1;
    end
    if (output_free_valid) begin
      freed[output_free_buffer] = 1'b1;
    end
  end

  assign refill = (!alloc_valid_q || buffer_take) && (free_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      alloc_valid_q <= 1'b0;
      alloc_buffer_q <= '0;
      pending_q <= '0;
    end else begin
      free_q <= (free_q & ~(refill ? (BufferCount'(1) << pick) : '0)) | freed;
      if (refill) begin
        alloc_valid_q  <= 1'b1;
        alloc_buffer_q <= pick;
      end else if (buffer_take) begin
        alloc_valid_q <= 1'b0;
      end
      if (buffer_take && !record_pop) begin
        pending_q <= pending_q + 1'b1;
      end else if (record_pop && !buffer_take) begin
        pending_q <= pending_q - 1'b1;
      end
    end
  end

  nsp_ingest_parser u_parser (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i(s_axis_tdata_i),
      .s_axis_tlast_i(s_axis_tlast_i),
      .start_ready_i(start_ready),
      .buffer_i(alloc_buffer_q),
      .buffer_take_o(buffer_take),
      .write_valid_o(write_valid),
      .write_half_o(write_half),
      .write_addr_o(write_addr),
      .write_data_o(write_data),
      .record_valid_o(record_valid),
      .record_o(record)
  );

  nsp_ingest_window #(
      .RecordDepth(RecordDepth)
  ) u_window (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .config_i(config_i),
      .flush_cycles_i(flush_cycles_i),
      .record_valid_i(record_valid),
      .record_i(record),
      .record_pop_o(record_pop),
      .free_valid_o(window_free_valid),
      .free_buffer_o(window_free_buffer),
      .tile_valid_o(tile_valid),
      .tile_ready_i(tile_ready),
      .tile_o(tile),
      .release_idle_i(release_idle),
      .events_empty_i(events_empty),
      .jump_taken_i(jump_taken_i),
      .jump_wait_o(jump_wait),
      .count_valid_o(count_valid[0]),
      .count_ready_i(count_ready[0]),
      .count_o(count[0]),
      .event_valid_o(event_valid[0]),
      .event_o(events[0]),
      .event_span_o(event_spans[0])
  );

  // Release is done when it holds no tile and the frame counter has decided its boundary
  assign release_idle = tile_ready && frame_ready;

  nsp_ingest_release u_release (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tile_valid_i(tile_valid),
      .tile_ready_o(tile_ready),
      .tile_i(tile),
      .beam_query_o(beam_query_o),
      .beam_reply_i(beam_reply_i),
      .epoch_i(epoch_i),
      .frame_start_o(frame_start),
      .frame_grain_o(frame_grain),
      .frame_step_o(frame_step),
      .frame_ready_i(frame_ready),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o(desc),
      .read_valid_o(read_valid),
      .read_ready_i(read_ready),
      .read_addr_o(read_addr),
      .count_valid_o(count_valid[2:1]),
      .count_ready_i(count_ready[2:1]),
      .count_o(count[2:1]),
      .event_valid_o(event_valid[1]),
      .event_o(events[1]),
      .event_span_o(event_spans[1]),
      .span_valid_o(span_valid_o),
      .span_beam_o(span_beam_o),
      .span_grain_o(span_grain_o),
      .span_missing_o(span_missing_o),
      .span_complete_o(span_complete_o)
  );

  nsp_ingest_frame u_frame (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .frame_grains_i(frame_grains_i),
      .start_i(frame_start),
      .grain_i(frame_grain),
      .step_i(frame_step),
      .ready_o(frame_ready),
      .frame_tick_o(frame_tick_o),
      .grain_o(grain_o)
  );

  nsp_ingest_store u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(store_init_done),
      .write_valid_i(write_valid),
      .write_half_i(write_half),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .read_valid_i(read_valid),
      .read_ready_o(read_ready),
      .read_addr_i(read_addr),
      .data_valid_o(data_valid),
      .data_ready_i(data_ready),
      .data_o(data),
      .scrub_req_i(scrub_req_i),
      .scrub_room_i(events_empty),
      .scrub_answer_o(scrub_answer_o),
      .event_valid_o(event_valid[3]),
      .event_o(events[3])
  );

  nsp_ingest_output u_output (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_i(desc),
      .data_valid_i(data_valid),
      .data_ready_o(data_ready),
      .data_i(data),
      .tile_valid_o(tile_valid_o),
      .tile_ready_i(tile_ready_i),
      .tile_o(tile_o),
      .free_valid_o(output_free_valid),
      .free_buffer_o(output_free_buffer),
      .count_valid_o(count_valid[3]),
      .count_ready_i(count_ready[3]),
      .count_o(count[3]),
      .event_valid_o(event_valid[2]),
      .event_o(events[2]),
      .corrected_valid_o(event_valid[4]),
      .corrected_o(events[4]),
      .issue_o(issue_o),
      .pending_o(pending_o),
      .pending_grain_o(pending_grain_o)
  );

  nsp_ingest_counters #(
      .Sources(CountSources)
  ) u_counters (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(counters_init_done),
      .count_valid_i(count_valid),
      .count_ready_o(count_ready),
      .count_i(count),
      .counter_read_i(counter_read_i),
      .counter_data_o(counter_data_o)
  );

  // Payload word events cover one grain
  assign event_spans[4:2] = '0;

  nsp_ingest_events #(
      .Sources(EventSources)
  ) u_events (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .event_valid_i(event_valid),
      .event_i(events),
      .event_span_i(event_spans),
      .error_valid_o(error_valid_o),
      .error_ready_i(error_ready_i),
      .error_o(error_o),
      .error_span_o(error_span_o),
      .error_lost_o(error_lost_o),
      .empty_o(events_empty)
  );

  // A confirmed jump follows every span that it released, and the new head waits for the beams
  `NSP_ASSERT(JumpAfterRelease, jump_wait |-> release_idle && !tile_valid)
  `NSP_ASSERT(NoLookupBeforePrime,
              jump_wait |-> !beam_query_o.valid && !span_valid_o && !frame_start && !frame_tick_o)
  `NSP_ASSERT(FreeOnlyHeld, (free_q & freed) == '0)
  `NSP_ASSERT(FreeNotAllocated, alloc_valid_q |-> !freed[alloc_buffer_q])
  `NSP_ASSERT(NoDoubleFree,
              !(window_free_valid && output_free_valid && window_free_buffer == output_free_buffer))
  `NSP_ASSERT(PendingBounded, pending_q <= PendingW'(RecordDepth))
  `NSP_ASSERT(NoAcceptBeforeReady, s_axis_tready_o |-> init_done_o)
  `NSP_ASSERT(HeldCopiesDone, held_q == !init_done_o)
  `NSP_ASSERT_KNOWN(TreadyKnown, s_axis_tready_o)
  `NSP_ASSERT_KNOWN(TileValidKnown, tile_valid_o)

endmodule
