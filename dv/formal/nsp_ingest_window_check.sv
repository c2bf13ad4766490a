// Reorder window checker

`include "nsp_check.svh"

// Follow one parsed packet, chosen freely, from its record to its tile or its drop
module nsp_ingest_window_check
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_ingest_pkg::*;
#(
    parameter int unsigned RecordDepth = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input config_t                      config_i,
    input logic                         record_valid_i,
    input packet_record_t               record_i,
    input logic                         record_pop_o,
    input logic                         free_valid_o,
    input logic           [BufferW-1:0] free_buffer_o,
    input logic                         tile_valid_o,
    input logic                         tile_ready_i,
    input tile_t                        tile_o,
    input logic                         count_valid_o,
    input count_event_t                 count_o,
    input logic                         event_valid_o,

    // The window's store of a checked packet in its slot
    input logic     store_i,
    input checked_t checked_i
);

  localparam int unsigned HeldW = $clog2(RecordDepth + 1);

  typedef enum logic [1:0] {
    WatchIdle,
    WatchParsed,
    WatchStored,
    WatchReleased
  } watch_e;

  `NSP_CHECK_START
  `NSP_CHECK_CHOICE(watch, 1)

  logic tile_fire;
  logic [HeldW-1:0] held_q;
  logic [BufferCount-1:0] live_q;
  watch_e watch_q;
  logic [BufferW-1:0] buffer_q;
  logic [SeqW-1:0] seq_q;
  logic [BeamW-1:0] beam_q;
  logic [GroupW-1:0] group_q;
  logic stored_q;
  logic watched_free;
  logic watched_tile;
  logic watched_place;
  logic [SeqW-1:0] seq_ahead;
  logic tile_before;

  assign tile_fire = tile_valid_o && tile_ready_i;

  // Count the records that wait for the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(record_valid_i) - HeldW'(record_pop_o);
    end
  end

  // Mirror the payload buffers that a packet holds until its drop or its tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < BufferCount; buffer++) begin
        if (record_valid_i && record_i.buffer == BufferW'(buffer)) begin
          live_q[buffer] <= 1'b1;
        end else if ((free_valid_o && free_buffer_o == BufferW'(buffer))
            || (tile_fire && tile_o.filled && tile_o.buffer == BufferW'(buffer))) begin
          live_q[buffer] <= 1'b0;
        end
      end
    end
  end

  // Apply only the modes that the control unit's commit accepts
  `NSP_CHECK_ASSUME(ModeLegal, 1'b1, 32'(config_i.beams_log2) <= $clog2(MaxBeams)
                    && 32'(config_i.channels_log2) <= $clog2(MaxChannels)
                    && 32'(config_i.channels_log2) >= $clog2(MinChannels)
                    && 32'(config_i.beams_log2) + 32'(config_i.channels_log2) <= $clog2
                    (MaxBeamChannels) && config_i.span <= Span32)

  // Send records the way the parser does: within the record FIFO's room and each in a buffer of
  // its own
  `NSP_CHECK_ASSUME(RecordWithRoom, record_valid_i, held_q < HeldW'(RecordDepth))
  `NSP_CHECK_ASSUME(RecordOwnBuffer, record_valid_i, !live_q[record_i.buffer])

  // Follow the watched packet
  assign watched_free = watch_q != WatchIdle && free_valid_o && free_buffer_o == buffer_q;
  assign watched_tile = watch_q != WatchIdle && tile_fire && tile_o.filled
      && tile_o.buffer == buffer_q;
  assign watched_place = tile_o.seq == seq_q && tile_o.beam == beam_q && tile_o.group == group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q  <= WatchIdle;
      buffer_q <= '0;
      seq_q    <= '0;
      beam_q   <= '0;
      group_q  <= '0;
    end else begin
      unique case (watch_q)
        WatchIdle: begin
          if (record_valid_i && watch) begin
            watch_q  <= WatchParsed;
            buffer_q <= record_i.buffer;
          end
        end
        WatchParsed: begin
          if (store_i && checked_i.buffer == buffer_q) begin
            watch_q <= WatchStored;
            seq_q   <= checked_i.seq;
            beam_q  <= checked_i.beam;
            group_q <= checked_i.group;
          end else if (watched_free) begin
            watch_q <= WatchIdle;
          end
        end
        WatchStored: begin
          if (watched_tile) begin
            watch_q <= WatchReleased;
          end
        end
        default: begin
          if (record_valid_i && record_i.buffer == buffer_q) begin
            watch_q <= WatchIdle;
          end
        end
      endcase
    end
  end

  // Order the released positions by sequence, taken modulo 2^32, then beam and group
  assign seq_ahead = tile_o.seq - seq_q;
  assign tile_before = seq_ahead[SeqW-1]
      || (seq_ahead == '0 && {tile_o.beam, tile_o.group} < {beam_q, group_q});

  // A dropped packet is counted and logged, a stored packet is counted as received
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= 1'b0;
    end else begin
      stored_q <= store_i;
    end
  end

  `NSP_CHECK(DropCounted, free_valid_o,
             count_valid_o && count_o.index != CountReceived && event_valid_o)
  `NSP_CHECK(StoreCounted, stored_q, count_valid_o && count_o.index == CountReceived)

  // The unbounded proof takes only the counts above, and a bounded proof takes every property
`ifndef NSP_CHECK_COUNTS_ONLY

  // The watched packet leaves once, by a drop before its store or in its own tile after it
  `NSP_CHECK(WatchedDroppedOnlyUnstored, watched_free, watch_q == WatchParsed)
  `NSP_CHECK(WatchedTileOnlyStored, watched_tile, watch_q == WatchStored)
  `NSP_CHECK(WatchedTileInPlace, watched_tile, watched_place)

  // No tile passes the stored packet's place, and its place carries it
  `NSP_CHECK(NothingOvertakes, watch_q == WatchStored && tile_fire, tile_before || watched_place)
  `NSP_CHECK(PlaceCarriesWatched, watch_q == WatchStored && tile_fire && watched_place,
             tile_o.filled && tile_o.buffer == buffer_q)

`endif

endmodule

bind nsp_ingest_window nsp_ingest_window_check #(
    .RecordDepth(RecordDepth)
) u_ingest_window_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .config_i(config_i),
    .record_valid_i(record_valid_i),
    .record_i(record_i),
    .record_pop_o(record_pop_o),
    .free_valid_o(free_valid_o),
    .free_buffer_o(free_buffer_o),
    .tile_valid_o(tile_valid_o),
    .tile_ready_i(tile_ready_i),
    .tile_o(tile_o),
    .count_valid_o(count_valid_o),
    .count_o(count_o),
    .event_valid_o(event_valid_o),
    .store_i(act && act_done && count_free && act_fill),
    .checked_i(checked)
);
