// RFI span collection

`include "nsp_assert.svh"

module nsp_rfi_collect
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_rfi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    // Ingest tiles
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  tile_beat_t in_data_i,
    input  config_t    config_i  [NumEpochs],

    // Channel state
    output logic                               state_req_o,
    output logic                               state_write_o,
    output logic           [   StateAddrW-1:0] state_addr_o,
    output channel_state_t [GroupChannels-1:0] state_wdata_o,
    input  logic                               state_gnt_i,
    input  logic                               state_rvalid_i,
    input  channel_state_t [GroupChannels-1:0] state_rdata_i,
    input  logic           [GroupChannels-1:0] state_rpoison_i,

    // Host mask
    output mask_read_t                     mask_read_o,
    input  logic                           mask_valid_i,
    input  logic       [GroupChannels-1:0] mask_data_i,

    // Span buffer writes
    input  logic                        buffer_free_i,
    output logic                        buffer_write_o,
    output logic        [SpanAddrW-1:0] buffer_addr_o,
    output clean_word_t                 buffer_wdata_o,

    // Finished spans
    output logic                            span_valid_o,
    input  logic                            span_ready_i,
    output span_t                           span_o,
    output logic  [MaxSpan-1:0][  SumW-1:0] span_sum_o,
    output logic  [MaxSpan-1:0][CountW-1:0] span_count_o,

    // Counts for the beam counters
    output logic             counts_valid_o,
    output logic [BeamW-1:0] counts_beam_o,
    output logic [     31:0] counts_excised_o,
    output logic [     31:0] counts_masked_o,

    // Item, grain and group in progress, for error reports
    output item_header_t              header_o,
    output logic         [GrainW-1:0] grain_o,
    output logic         [GroupW-1:0] group_o
);

  localparam int unsigned LaneTagW = $clog2(GroupChannels);
  localparam int unsigned Lanes = GroupChannels;

  typedef enum logic [3:0] {
    StateIdle,
    StateRead,
    StateCollect,
    StateFeed,
    StateWait,
    StateWrite,
    StateStore,
    StateFinish
  } phase_e;

  phase_e phase_q;
  item_header_t header_q;
  config_t active_config;
  logic header_only_q;
  logic [GroupW-1:0] group_q;
  logic [1:0] grain_q;
  logic [MaxSpan/GrainSamples-1:0] grain_select_q;
  logic [2:0] beat_q;
  logic [LaneTagW:0] feed_q;
  logic [LaneTagW:0] done_q;
  logic state_pending_q;
  logic state_got_q;
  logic mask_got_q;
  logic [3:0] write_q;
  logic span_last_q;

  logic [GrainSamples-1:0][Lanes-1:0][RawW-1:0] power_q;
  logic [GrainSamples-1:0] present_q;
  logic [Lanes-1:0] mask_q;
  channel_state_t [Lanes-1:0] lane_state_q;
  logic [GrainSamples-1:0][Lanes-1:0][CleanW-1:0] value_q;
  logic [GrainSamples-1:0][Lanes-1:0] weight_q;
  logic [MaxSpan-1:0][SumW-1:0] sum_q;
  logic [MaxSpan-1:0][CountW-1:0] count_q;
  logic [31:0] excised_q;
  logic [31:0] masked_q;
  logic [GrainW-1:0] grain_index;
  logic prime_clear_q;
  logic [GrainW-1:0] item_elapsed_q;
  logic [ElapsedW-1:0] elapsed_q;
  logic in_accept;
  logic [GroupW-1:0] group_mask;
  logic [2:0] span_grains;

  // Lane pipeline ports
  logic lane_valid;
  logic [LaneTagW-1:0] lane_tag;
  logic [GrainSamples-1:0][RawW-1:0] lane_power;
  channel_state_t lane_state;
  logic lane_out_valid;
  logic [LaneTagW-1:0] lane_out_tag;
  logic [GrainSamples-1:0][CleanW-1:0] lane_out_value;
  logic [GrainSamples-1:0] lane_out_weight;
  channel_state_t lane_out_state;
  logic [3:0] lane_out_excised;
  logic [3:0] lane_out_masked;

  assign active_config = config_i[header_q.epoch];
  assign grain_index = header_q.grain + GrainW'(grain_q);
  assign group_mask = GroupW'((1 << (active_config.channels_log2 - 4'd5)) - 1);

  // Accept headers when idle and beats while collecting a grain
  assign in_ready_o = ready_i
      && (((phase_q == StateIdle) && buffer_free_i && !span_valid_o)
          || (phase_q == StateCollect));
  assign in_accept = in_valid_i && in_ready_o;

  // Sequence the span, group by group and grain by grain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= StateIdle;
      header_q <= '0;
      header_only_q <= 1'b0;
      group_q <= '0;
      grain_q <= '0;
      grain_select_q <= '0;
      beat_q <= '0;
      feed_q <= '0;
      write_q <= '0;
      span_last_q <= 1'b0;
      state_pending_q <= 1'b0;
      state_got_q <= 1'b0;
      mask_got_q <= 1'b0;
      present_q <= '0;
      power_q <= '0;
      span_valid_o <= 1'b0;
    end else begin
      if (span_valid_o && span_ready_i) begin
        span_valid_o <= 1'b0;
      end
      unique case (phase_q)
        StateIdle: begin
          if (in_accept && in_data_i.is_header) begin
            header_q <= in_data_i.header;
            header_only_q <= in_data_i.last;
            if (in_data_i.last) begin
              span_valid_o <= 1'b1;
            end else begin
              phase_q <= StateCollect;
              beat_q  <= '0;
            end
          end
        end
        StateCollect: begin
          if (in_accept) begin
            power_q[beat_q] <= in_data_i.power;
            present_q[beat_q] <= in_data_i.present;
            beat_q <= beat_q + 1'b1;
            if (beat_q == '0) begin
              group_q <= in_data_i.group;
              grain_q <= in_data_i.sample[4:3];
              grain_select_q <= (MaxSpan / GrainSamples)'(1) << in_data_i.sample[4:3];
            end
            if (beat_q == 3'(GrainSamples - 1)) begin
              span_last_q <= in_data_i.last;
              phase_q <= StateRead;
              state_pending_q <= 1'b0;
              state_got_q <= 1'b0;
              mask_got_q <= 1'b0;
            end
          end
        end
        StateRead: begin
          if (state_req_o && state_gnt_i) begin
            state_pending_q <= 1'b1;
          end
          if (state_rvalid_i) begin
            state_got_q <= 1'b1;
          end
          if (mask_valid_i) begin
            mask_got_q <= 1'b1;
          end
          if ((state_got_q || state_rvalid_i) && (mask_got_q || mask_valid_i)) begin
            phase_q <= StateFeed;
          end
          feed_q <= '0;
        end
        StateFeed: begin
          feed_q <= feed_q + 1'b1;
          if (feed_q == (LaneTagW + 1)'(Lanes - 1)) begin
            phase_q <= StateWait;
          end
        end
        StateWait: begin
          if (done_q == (LaneTagW + 1)'(Lanes)) begin
            phase_q <= StateWrite;
            write_q <= '0;
          end
        end
        StateWrite: begin
          write_q <= write_q + 1'b1;
          if (write_q == 4'(GrainSamples - 1)) begin
            phase_q <= StateStore;
          end
        end
        StateStore: begin
          if (state_gnt_i) begin
            beat_q  <= '0;
            phase_q <= span_last_q ? StateFinish : StateCollect;
          end
        end
        StateFinish: begin
          span_valid_o <= 1'b1;
          phase_q <= StateIdle;
        end
        default: phase_q <= StateIdle;
      endcase
    end
  end

  // Collect the channel states and the host mask of the group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_state_q <= '0;
      mask_q <= '0;
    end else begin
      if (state_rvalid_i) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          lane_state_q[lane] <= state_rpoison_i[lane] ? '0 : state_rdata_i[lane];
        end
      end
      if (mask_valid_i) begin
        mask_q <= mask_data_i;
      end
      if (lane_out_valid) begin
        lane_state_q[lane_out_tag] <= lane_out_state;
      end
    end
  end

  // Match the grain with the prime start a cycle after the grain is taken. The lanes are fed only
  // after the state read, several cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_clear_q <= 1'b0;
    end else begin
      prime_clear_q <= (grain_index == header_q.prime_start);
    end
  end

  // Count grains since the prime start for the settle ramp, saturating, over two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [GrainW-1:0] elapsed;
    if (!rst_ni) begin
      item_elapsed_q <= '0;
      elapsed_q <= '0;
    end else begin
      item_elapsed_q <= header_q.grain - header_q.prime_start;
      elapsed = item_elapsed_q + GrainW'(grain_q);
      elapsed_q <= (elapsed > GrainW'({ElapsedW{1'b1}})) ? '1 : ElapsedW'(elapsed);
    end
  end

  // Count the grains of the span from the configured packet span
  always_comb begin
    unique case (active_config.span)
      Span16:  span_grains = 3'd2;
      Span32:  span_grains = 3'd4;
      default: span_grains = 3'd1;
    endcase
  end

  // Read the group's states before every grain and store them after it
  assign state_req_o = ((phase_q == StateRead) && !state_pending_q) || (phase_q == StateStore);
  assign state_write_o = (phase_q == StateStore);
  assign state_addr_o = StateAddrW'((StateAddrW'(header_q.beam)
                                     << (active_config.channels_log2 - 4'd5))
                                    | StateAddrW'(group_q & group_mask));
  assign state_wdata_o = lane_state_q;

  // Register the mask read, which follows the late grant of the state RAMs. The mask answer is
  // awaited on its own, so the extra cycle only delays the feed when the mask answers last.
  mask_read_t mask_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_read_q <= '0;
    end else begin
      mask_read_q.valid <= (phase_q == StateRead) && state_req_o && state_gnt_i;
      mask_read_q.epoch <= header_q.epoch;
      mask_read_q.word  <= MaskWordW'(group_q);
    end
  end

  assign mask_read_o = mask_read_q;

  assign header_o = header_q;
  assign grain_o = grain_index;
  assign group_o = group_q;

  // Feed the lanes one channel a cycle
  always_comb begin
    lane_valid = (phase_q == StateFeed);
    lane_tag   = feed_q[LaneTagW-1:0];
    for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
      lane_power[sample] = power_q[sample][lane_tag];
    end
    lane_state = prime_clear_q ? '0 : lane_state_q[lane_tag];
  end

  nsp_rfi_lane #(
      .TagW(LaneTagW)
  ) u_lane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (lane_valid),
      .in_tag_i      (lane_tag),
      .in_power_i    (lane_power),
      .in_present_i  (present_q),
      .in_host_mask_i(mask_q[lane_tag]),
      .in_state_i    (lane_state),
      .in_elapsed_i  (elapsed_q),
      .config_i      (active_config),
      .out_valid_o   (lane_out_valid),
      .out_tag_o     (lane_out_tag),
      .out_value_o   (lane_out_value),
      .out_weight_o  (lane_out_weight),
      .out_state_o   (lane_out_state),
      .out_excised_o (lane_out_excised),
      .out_masked_o  (lane_out_masked)
  );

  // Gather lane results into the grain block and the zero-DM sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      value_q <= '0;
      weight_q <= '0;
      sum_q <= '0;
      count_q <= '0;
      excised_q <= '0;
      masked_q <= '0;
    end else begin
      if (phase_q == StateFeed && feed_q == '0) begin
        done_q <= '0;
      end else if (lane_out_valid) begin
        done_q <= done_q + 1'b1;
      end
      if ((phase_q == StateIdle) && in_accept && in_data_i.is_header) begin
        sum_q <= '0;
        count_q <= '0;
        excised_q <= '0;
        masked_q <= '0;
      end else if (lane_out_valid) begin
        for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
          value_q[sample][lane_out_tag]  <= lane_out_value[sample];
          weight_q[sample][lane_out_tag] <= lane_out_weight[sample];
        end

        // Add to every grain's sums under its own select, because the grain number would fan
        // out through a long buffer tree to the sum select and the adds behind it
        for (int unsigned grain = 0; grain < MaxSpan / GrainSamples; grain++) begin
          for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
            if (grain_select_q[grain] && lane_out_weight[sample]) begin
              sum_q[grain*GrainSamples+sample] <= sum_q[grain*GrainSamples+sample] + SumW'($signed(
                  lane_out_value[sample]
              ));
              count_q[grain*GrainSamples+sample] <= count_q[grain*GrainSamples+sample] + 1'b1;
            end
          end
        end
        excised_q <= excised_q + 32'(lane_out_excised);
        masked_q  <= masked_q + 32'(lane_out_masked);
      end
    end
  end

  // Write the cleaned grain into the span buffer
  assign buffer_write_o = (phase_q == StateWrite);
  assign buffer_addr_o  = SpanAddrW'({group_q, grain_q, write_q[2:0]});
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      buffer_wdata_o.value[lane]  = value_q[write_q[2:0]][lane];
      buffer_wdata_o.weight[lane] = weight_q[write_q[2:0]][lane];
    end
  end

  // Hand the finished span over
  assign span_o.header = header_q;
  assign span_o.header_only = header_only_q;
  assign span_o.grains = span_grains;
  assign span_o.last_group = group_q;
  assign span_sum_o = sum_q;
  assign span_count_o = count_q;

  assign counts_valid_o = (phase_q == StateFinish);
  assign counts_beam_o = header_q.beam;
  assign counts_excised_o = excised_q;
  assign counts_masked_o = masked_q;

  // Check the sequencing
  `NSP_ASSERT(SamplesOfGrainInOrder,
              in_accept && !in_data_i.is_header |-> in_data_i.sample[2:0] == beat_q)
  `NSP_ASSERT(PrimeMatchSettled, (phase_q == StateFeed) |-> $stable(grain_q) && $stable(header_q))
  `NSP_ASSERT(GrainSelectMatches,
              phase_q == StateFeed |-> grain_select_q == (MaxSpan / GrainSamples)'(1) << grain_q)
  `NSP_ASSERT(LaneResultsDuringWait,
              lane_out_valid |-> (phase_q == StateFeed) || (phase_q == StateWait))
  `NSP_ASSERT(SpanEndsWithLastGroup,
              in_accept && !in_data_i.is_header && in_data_i.last |-> in_data_i.last_group)
  `NSP_ASSERT(SpanHeldUntilTaken, span_valid_o && !span_ready_i |=> span_valid_o)

endmodule
