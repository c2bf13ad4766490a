// Far output queue and saturation counters

`include "nsp_assert.svh"

module nsp_fdmt_far_output
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  item_header_t              header_i,
    // Beats that leave as they arrive
    input  logic                      header_take_i,
    input  logic                      header_item_i,
    input  logic                      rows_in_flight_i,
    output logic                      header_pending_o,
    // Head of the routes, which names the item of the rows leaving the merge unit
    input  logic                      route_busy_i,
    input  logic                      route_item_i,
    input  logic          [BeamW-1:0] route_beam_i,
    output logic                      final_hold_o,
    input  logic                      pass_take_i,
    input  row_beat_t                 in_data_i,
    // Merged rows
    input  logic                      merge_take_i,
    input  row_result_t               merge_out_i,
    input  logic                      final_stage_i,
    input  logic                      last_subband_i,
    // Rows to the boxcar
    output logic                      out_room_o,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output row_beat_t                 out_data_o,
    // Counters
    input  counter_read_t             counter_read_i,
    output logic          [     31:0] counter_data_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLevelW = $clog2(OutDepth + 1);

  logic out_push;
  row_beat_t out_beat;
  logic header_pending_q;
  logic header_emit;
  logic pending_item_q;
  logic predecessor_rows;
  item_header_t pending_header_q;
  logic unused_in_fields;

  // Drop the subband, the header flag and the item, because the take signals and the routes tell
  // them apart
  assign unused_in_fields = ^{in_data_i.is_header, in_data_i.subband, merge_out_i.item};

  // Hold a header that arrives while the rows of the item before it are in flight, and send it
  // once the routes reach its own item, ahead of its first final row
  assign predecessor_rows = route_busy_i && route_item_i != pending_item_q;
  assign header_emit = header_pending_q && !predecessor_rows && out_room_o;
  assign header_pending_o = header_pending_q;
  assign final_hold_o = header_pending_q && route_item_i == pending_item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_pending_q <= 1'b0;
    end else if (header_take_i && rows_in_flight_i) begin
      header_pending_q <= 1'b1;
    end else if (header_emit) begin
      header_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_take_i) begin
      pending_header_q <= in_data_i.header;
      pending_item_q   <= header_item_i;
    end
  end

  // Form the output beats
  always_comb begin
    out_push = 1'b0;
    out_beat = '0;
    if (header_emit) begin
      out_push = 1'b1;
      out_beat.is_header = 1'b1;
      out_beat.header = pending_header_q;
    end else if (header_take_i && !rows_in_flight_i) begin
      out_push = 1'b1;
      out_beat.is_header = 1'b1;
      out_beat.header = in_data_i.header;
      out_beat.last = in_data_i.last;
    end else if (pass_take_i) begin
      out_push = 1'b1;
      out_beat.row = in_data_i.row;
      out_beat.count = in_data_i.count;
      out_beat.last = in_data_i.last;
      for (int unsigned k = 0; k < GrainSamples; k++) begin
        if (k < (GrainSamples >> header_i.level)) begin
          out_beat.sample[k] = in_data_i.sample[k];
        end
      end
    end else if (final_stage_i) begin
      out_push = merge_take_i;
      out_beat.row = merge_out_i.row;
      out_beat.sample = merge_out_i.sample;
      out_beat.count = merge_out_i.count;
      out_beat.last = merge_out_i.last && last_subband_i;
    end
  end

  logic out_queue_valid;
  logic [OutLevelW-1:0] out_level;

  nsp_fifo_sync #(
      .Width($bits(row_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_room_o),
      .in_data_i  (out_beat),
      .out_valid_o(out_queue_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .level_o    (out_level)
  );

  // Drive out_valid_o from a flop of its own, because the queue's output flag also enables every
  // bit of its output register. The queue's head is valid whenever it holds a beat, so the flag
  // follows the next level.
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_push || out_level > OutLevelW'(1)
          || (out_level == OutLevelW'(1) && !out_ready_i);
    end
  end

  assign out_valid_o = out_valid_q;

  // Count saturated samples per beam

  // Add each item's saturations in a register of its own and write the sum into the beam's count
  // after the item's last row. A select among every beam's count ahead of the add does not fit in
  // a cycle on the full build, and each beam's count changes only once per item this way.
  logic take_q;
  logic take_end_q;
  logic take_item_q;
  logic [BeamW-1:0] take_beam_q;
  logic [SaturationW-1:0] take_saturated_q;
  logic [1:0][SaturationCountW-1:0] item_saturated_q;
  logic [SaturationCountW-1:0] item_total;
  logic flush_q;
  logic [BeamW-1:0] flush_beam_q;
  logic [SaturationCountW-1:0] flush_total_q;
  logic write_q;
  logic [BeamW-1:0] write_beam_q;
  logic [SaturationCountW-1:0] write_total_q;
  logic [SaturationCountW-1:0] write_count_q;
  logic [MaxBeams-1:0][SaturationCountW-1:0] saturated_q;
  logic counter_hit_q;
  logic [BeamW-1:0] counter_beam_q;

  assign item_total = item_saturated_q[take_item_q] + SaturationCountW'(take_saturated_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      take_end_q <= 1'b0;
      take_item_q <= 1'b0;
      take_beam_q <= '0;
      take_saturated_q <= '0;
      item_saturated_q <= '0;
      flush_q <= 1'b0;
      flush_beam_q <= '0;
      flush_total_q <= '0;
      write_q <= 1'b0;
      write_beam_q <= '0;
      write_total_q <= '0;
      write_count_q <= '0;
      saturated_q <= '0;
      counter_hit_q <= 1'b0;
      counter_beam_q <= '0;
      counter_data_o <= '0;
    end else begin
      // Register the merged row
      take_q <= merge_take_i;
      take_end_q <= merge_take_i && final_stage_i && last_subband_i && merge_out_i.last;
      if (merge_take_i) begin
        take_item_q <= route_item_i;
        take_beam_q <= route_beam_i;
        take_saturated_q <= merge_out_i.saturated;
      end

      // Add to the item's sum
      flush_q <= take_q && take_end_q;
      if (take_q && take_end_q) begin
        item_saturated_q[take_item_q] <= '0;
        flush_beam_q <= take_beam_q;
        flush_total_q <= item_total;
      end else if (take_q) begin
        item_saturated_q[take_item_q] <= item_total;
      end

      // Read the beam's count
      write_q <= flush_q;
      if (flush_q) begin
        write_beam_q  <= flush_beam_q;
        write_total_q <= flush_total_q;
        write_count_q <= saturated_q[flush_beam_q];
      end

      // Write the beam's new count
      if (write_q) begin
        saturated_q[write_beam_q] <= write_count_q + write_total_q;
      end

      counter_hit_q  <= counter_read_i.valid && counter_read_i.index == CountSaturated;
      counter_beam_q <= counter_read_i.beam;
      counter_data_o <= counter_hit_q ? saturated_q[counter_beam_q] : '0;
    end
  end

  `NSP_ASSERT(PushWithRoom, out_push |-> out_room_o)
  `NSP_ASSERT(OutValidMatchesQueue, out_valid_o == out_queue_valid)
  `NSP_ASSERT(OneSourceAtATime, $onehot0({header_emit, header_take_i && !rows_in_flight_i,
                                          pass_take_i, merge_take_i && final_stage_i}))
  `NSP_ASSERT(OneHeaderAhead, header_pending_q |-> !header_take_i)
  `NSP_ASSERT(DeferOnlyItems, header_take_i && rows_in_flight_i |-> !in_data_i.last)
  `NSP_ASSERT(CountReadAfterWrite, flush_q && write_q |-> flush_beam_q != write_beam_q)
  `NSP_ASSERT(
      HeaderBeforeItsRows,
      merge_take_i && final_stage_i |-> !(header_pending_q && route_item_i == pending_item_q))

endmodule
