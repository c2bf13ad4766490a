// RFI span collection

`include "nsp_assert.svh"

module nsp_rfi_collect
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_rfi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Unit initialization done, now and in the next cycle
    input logic ready_i,
    input logic ready_next_i,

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

    // Span buffer writes, with the fill buffer's state in the next cycle
    input  logic                        buffer_free_i,
    input  logic                        buffer_free_next_i,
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
  localparam int unsigned Slots = 2;
  localparam int unsigned TagW = LaneTagW + 1;
  localparam int unsigned SpanGrains = MaxSpan / GrainSamples;

  // Span phases
  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseSpan,
    PhaseFinish
  } phase_e;

  // Stages of a grain's state bank
  typedef enum logic [2:0] {
    BankEmpty,
    BankRead,
    BankReady,
    BankFeed,
    BankFlight,
    BankWrite,
    BankStore
  } bank_e;

  phase_e phase_q;
  phase_e phase_d;
  item_header_t header_q;
  config_t active_config;
  logic header_only_q;
  logic [GroupW-1:0] group_mask;
  logic [2:0] span_grains;
  logic in_accept;
  logic [2:0] beat_q;
  logic collected_all_q;
  logic collected_all_d;
  logic span_valid_d;
  logic in_ready_q;
  logic have_previous_q;
  logic [GroupW-1:0] previous_group_q;
  logic [GroupW-1:0] last_group_q;

  // Input side of each slot, held from the first beat to the end of the feed
  logic fill_slot_q;
  logic fill_slot_d;
  logic [Slots-1:0] input_full_q;
  logic [Slots-1:0] input_full_d;
  logic [Slots-1:0][GrainSamples-1:0][Lanes-1:0][RawW-1:0] power_q;
  logic [Slots-1:0][GrainSamples-1:0] present_q;
  logic [Slots-1:0][GroupW-1:0] group_q;
  logic [Slots-1:0][1:0] grain_q;
  logic [Slots-1:0] last_q;
  logic [Slots-1:0] same_q;
  logic [Slots-1:0] prime_clear_q;
  logic [GrainW-1:0] item_elapsed_q;
  logic [Slots-1:0][ElapsedW-1:0] elapsed_q;

  // Bank side of each slot, held from the state read to the state store
  bank_e [Slots-1:0] bank_q;
  logic [Slots-1:0][GroupW-1:0] bank_group_q;
  logic [Slots-1:0][1:0] bank_grain_q;
  logic [Slots-1:0][SpanGrains-1:0] bank_select_q;
  logic [Slots-1:0] bank_last_q;
  logic [Slots-1:0][Lanes-1:0] mask_q;
  channel_state_t [Slots-1:0][Lanes-1:0] lane_state_q;
  logic [Slots-1:0][GrainSamples-1:0][Lanes-1:0][CleanW-1:0] value_q;
  logic [Slots-1:0][GrainSamples-1:0][Lanes-1:0] weight_q;
  logic [Slots-1:0][LaneTagW:0] done_q;

  // Stage pointers, each stepping through the slots in grain order
  logic read_slot_q;
  logic feed_slot_q;
  logic write_slot_q;
  logic state_pending_q;
  logic state_got_q;
  logic mask_sent_q;
  logic mask_got_q;
  logic [LaneTagW:0] feed_q;
  logic [2:0] write_q;
  mask_read_t mask_read_q;

  logic [MaxSpan-1:0][SumW-1:0] sum_q;
  logic [MaxSpan-1:0][CountW-1:0] count_q;
  logic [31:0] excised_q;
  logic [31:0] masked_q;

  // Stage conditions
  logic read_wanted;
  logic read_ram;
  logic read_issue;
  logic read_done;
  logic feed_start;
  logic feed_forward_ready;
  logic store_req;
  logic feed_last;
  logic [GroupW-1:0] state_group;
  logic out_slot;
  logic [LaneTagW-1:0] out_lane;

  // Lane pipeline ports
  logic lane_valid;
  logic [TagW-1:0] lane_tag;
  logic [GrainSamples-1:0][RawW-1:0] lane_power;
  channel_state_t lane_state;
  logic lane_out_valid;
  logic [TagW-1:0] lane_out_tag;
  logic [GrainSamples-1:0][CleanW-1:0] lane_out_value;
  logic [GrainSamples-1:0] lane_out_weight;
  channel_state_t lane_out_state;
  logic [3:0] lane_out_excised;
  logic [3:0] lane_out_masked;

  assign active_config = config_i[header_q.epoch];
  assign group_mask = GroupW'((1 << (active_config.channels_log2 - 4'd5)) - 1);

  // Accept a header when idle and the beats of a grain while its input slot is free. The flag is
  // registered from the next states, so that in_ready_o leaves a flop.
  function automatic logic intake_ready(logic ready, phase_e phase, logic buffer_free,
                                        logic span_waiting, logic collected_all, logic slot_full);
    return ready && (((phase == PhaseIdle) && buffer_free && !span_waiting)
                     || ((phase == PhaseSpan) && !collected_all && !slot_full));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= intake_ready(
          ready_next_i,
          phase_d,
          buffer_free_next_i,
          span_valid_d,
          collected_all_d,
          input_full_d[fill_slot_d]
      );
    end
  end

  assign in_ready_o = in_ready_q;
  assign in_accept  = in_valid_i && in_ready_o;

  // Count grains since the prime start for the settle ramp, saturating. Grains wrap at 2^32, so a
  // difference of 2^31 or more puts the grain before the prime start, where the count is 0.
  function automatic logic [ElapsedW-1:0] settle_elapsed(logic [GrainW-1:0] item_elapsed,
                                                         logic [1:0] grain);
    logic [GrainW-1:0] elapsed;
    elapsed = item_elapsed + GrainW'(grain);
    if (elapsed[GrainW-1]) begin
      return '0;
    end
    return (elapsed > GrainW'({ElapsedW{1'b1}})) ? '1 : ElapsedW'(elapsed);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_elapsed_q <= '0;
    end else begin
      item_elapsed_q <= header_q.grain - header_q.prime_start;
    end
  end

  // Step the span phase, the input slots and the span handover
  always_comb begin
    phase_d = phase_q;
    span_valid_d = span_valid_o && !span_ready_i;
    collected_all_d = collected_all_q;
    fill_slot_d = fill_slot_q;
    input_full_d = input_full_q;
    unique case (phase_q)
      PhaseIdle: begin
        if (in_accept && in_data_i.is_header) begin
          collected_all_d = 1'b0;
          if (in_data_i.last) begin
            span_valid_d = 1'b1;
          end else begin
            phase_d = PhaseSpan;
          end
        end
      end
      PhaseSpan: begin
        if (in_accept && (beat_q == 3'(GrainSamples - 1))) begin
          input_full_d[fill_slot_q] = 1'b1;
          fill_slot_d = !fill_slot_q;
          if (in_data_i.last) begin
            collected_all_d = 1'b1;
          end
        end
        if (store_req && state_gnt_i && bank_last_q[write_slot_q]) begin
          phase_d = PhaseFinish;
        end
      end
      PhaseFinish: begin
        span_valid_d = 1'b1;
        phase_d = PhaseIdle;
      end
      default: phase_d = PhaseIdle;
    endcase
    if (feed_last) begin
      input_full_d[feed_slot_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
      span_valid_o <= 1'b0;
      fill_slot_q <= 1'b0;
      input_full_q <= '0;
      collected_all_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      span_valid_o <= span_valid_d;
      fill_slot_q <= fill_slot_d;
      input_full_q <= input_full_d;
      collected_all_q <= collected_all_d;
    end
  end

  // Collect each grain into the next input slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
      header_only_q <= 1'b0;
      beat_q <= '0;
      have_previous_q <= 1'b0;
      previous_group_q <= '0;
      last_group_q <= '0;
      power_q <= '0;
      present_q <= '0;
      group_q <= '0;
      grain_q <= '0;
      last_q <= '0;
      same_q <= '0;
      prime_clear_q <= '0;
      elapsed_q <= '0;
    end else begin
      unique case (phase_q)
        PhaseIdle: begin
          if (in_accept && in_data_i.is_header) begin
            header_q <= in_data_i.header;
            header_only_q <= in_data_i.last;
            have_previous_q <= 1'b0;
            beat_q <= '0;
          end
        end
        PhaseSpan: begin
          if (in_accept) begin
            power_q[fill_slot_q][beat_q] <= in_data_i.power;
            present_q[fill_slot_q][beat_q] <= in_data_i.present;
            beat_q <= beat_q + 1'b1;
            if (beat_q == '0) begin
              group_q[fill_slot_q] <= in_data_i.group;
              grain_q[fill_slot_q] <= in_data_i.sample[4:3];
            end
            if (beat_q == 3'(GrainSamples - 1)) begin
              last_q[fill_slot_q] <= in_data_i.last;
              same_q[fill_slot_q] <= have_previous_q && (in_data_i.group == previous_group_q);
              prime_clear_q[fill_slot_q] <= (header_q.grain + GrainW'(grain_q[fill_slot_q]))
                  == header_q.prime_start;
              elapsed_q[fill_slot_q] <= settle_elapsed(item_elapsed_q, grain_q[fill_slot_q]);
              have_previous_q <= 1'b1;
              previous_group_q <= in_data_i.group;
              if (in_data_i.last) begin
                last_group_q <= in_data_i.group;
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Read the group's states into the slot's bank, or take them from the previous grain of the
  // same group as they leave the lanes. A read waits while the other slot still forwards from
  // this bank.
  assign read_wanted = (bank_q[read_slot_q] == BankEmpty) && input_full_q[read_slot_q]
      && (phase_q == PhaseSpan);
  assign read_ram = !same_q[read_slot_q];
  assign read_issue = read_wanted && read_ram && !state_pending_q && !store_req
      && !(same_q[!read_slot_q] && ((bank_q[!read_slot_q] == BankReady)
                                    || (bank_q[!read_slot_q] == BankFeed)));
  assign read_done = (bank_q[read_slot_q] == BankRead)
      && (state_got_q || state_rvalid_i) && (mask_got_q || mask_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= 1'b0;
      state_pending_q <= 1'b0;
      state_got_q <= 1'b0;
      mask_sent_q <= 1'b0;
      mask_got_q <= 1'b0;
      mask_q <= '0;
    end else begin
      if (read_done) begin
        read_slot_q <= !read_slot_q;
        state_pending_q <= 1'b0;
        state_got_q <= 1'b0;
        mask_sent_q <= 1'b0;
        mask_got_q <= 1'b0;
      end else begin
        if (read_issue && state_gnt_i) begin
          state_pending_q <= 1'b1;
        end
        if (read_wanted && !read_ram) begin
          state_got_q <= 1'b1;
        end
        if (state_rvalid_i) begin
          state_got_q <= 1'b1;
        end
        if (mask_read_q.valid) begin
          mask_sent_q <= 1'b1;
        end
        if (mask_valid_i) begin
          mask_got_q <= 1'b1;
        end
      end
      if (mask_valid_i) begin
        mask_q[read_slot_q] <= mask_data_i;
      end
    end
  end

  // Register the mask read, which follows the late grant of the state RAMs. The mask answer is
  // awaited on its own, so the extra cycle only delays the feed when the mask answers last.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_read_q <= '0;
    end else begin
      mask_read_q.valid <= !mask_sent_q && !mask_read_q.valid
          && ((read_issue && state_gnt_i) || (read_wanted && !read_ram));
      mask_read_q.epoch <= header_q.epoch;
      mask_read_q.word <= MaskWordW'(group_q[read_slot_q]);
    end
  end

  assign mask_read_o = mask_read_q;

  // Feed a slot once its states are in, after the previous feed, and for a grain of the same
  // group only after the previous grain's first channel has left the lanes
  assign feed_forward_ready = !same_q[feed_slot_q] || (bank_q[!feed_slot_q] != BankFlight)
      || (done_q[!feed_slot_q] != '0);
  assign feed_start = (bank_q[feed_slot_q] == BankReady) && feed_forward_ready;
  assign feed_last = (bank_q[feed_slot_q] == BankFeed) && (feed_q == (LaneTagW + 1)'(Lanes - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_slot_q <= 1'b0;
      feed_q <= '0;
      bank_group_q <= '0;
      bank_grain_q <= '0;
      bank_select_q <= '0;
      bank_last_q <= '0;
    end else begin
      if (feed_start) begin
        feed_q <= '0;
        bank_group_q[feed_slot_q] <= group_q[feed_slot_q];
        bank_grain_q[feed_slot_q] <= grain_q[feed_slot_q];
        bank_select_q[feed_slot_q] <= SpanGrains'(1) << grain_q[feed_slot_q];
        bank_last_q[feed_slot_q] <= last_q[feed_slot_q];
      end else if (bank_q[feed_slot_q] == BankFeed) begin
        feed_q <= feed_q + 1'b1;
        if (feed_last) begin
          feed_slot_q <= !feed_slot_q;
        end
      end
    end
  end

  // Step each bank through its stages
  assign store_req = bank_q[write_slot_q] == BankStore;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= {Slots{BankEmpty}};
      write_slot_q <= 1'b0;
      write_q <= '0;
    end else begin
      if ((read_issue && state_gnt_i) || (read_wanted && !read_ram)) begin
        bank_q[read_slot_q] <= BankRead;
      end
      if (read_done) begin
        bank_q[read_slot_q] <= BankReady;
      end
      if (feed_start) begin
        bank_q[feed_slot_q] <= BankFeed;
      end
      if (feed_last) begin
        bank_q[feed_slot_q] <= BankFlight;
      end
      if ((bank_q[write_slot_q] == BankFlight) && (done_q[write_slot_q] == (LaneTagW + 1)'(Lanes)))
      begin
        bank_q[write_slot_q] <= BankWrite;
        write_q <= '0;
      end
      if (bank_q[write_slot_q] == BankWrite) begin
        write_q <= write_q + 1'b1;
        if (write_q == 3'(GrainSamples - 1)) begin
          bank_q[write_slot_q] <= BankStore;
        end
      end
      if (store_req && state_gnt_i) begin
        bank_q[write_slot_q] <= BankEmpty;
        write_slot_q <= !write_slot_q;
      end
    end
  end

  // Share the state port between the store of the oldest grain and the read of the next
  assign state_req_o = store_req || read_issue;
  assign state_write_o = store_req;
  assign state_group = store_req ? bank_group_q[write_slot_q] : group_q[read_slot_q];
  assign state_addr_o = StateAddrW'((StateAddrW'(header_q.beam)
                                     << (active_config.channels_log2 - 4'd5))
                                    | StateAddrW'(state_group & group_mask));
  assign state_wdata_o = lane_state_q[write_slot_q];

  assign header_o = header_q;
  assign grain_o = header_q.grain + GrainW'(grain_q[read_slot_q]);
  assign group_o = group_q[read_slot_q];

  // Count the grains of the span from the configured packet span
  always_comb begin
    unique case (active_config.span)
      Span16:  span_grains = 3'd2;
      Span32:  span_grains = 3'd4;
      default: span_grains = 3'd1;
    endcase
  end

  // Feed the lanes one channel a cycle, tagged with the slot
  always_comb begin
    logic [LaneTagW-1:0] lane;
    lane = feed_q[LaneTagW-1:0];
    lane_valid = bank_q[feed_slot_q] == BankFeed;
    lane_tag = {feed_slot_q, lane};
    for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
      lane_power[sample] = power_q[feed_slot_q][sample][lane];
    end
    if (prime_clear_q[feed_slot_q]) begin
      lane_state = '0;
    end else if (same_q[feed_slot_q]) begin
      lane_state = lane_state_q[!feed_slot_q][lane];
    end else begin
      lane_state = lane_state_q[feed_slot_q][lane];
    end
  end

  nsp_rfi_lane #(
      .TagW(TagW)
  ) u_lane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (lane_valid),
      .in_tag_i      (lane_tag),
      .in_power_i    (lane_power),
      .in_present_i  (present_q[feed_slot_q]),
      .in_host_mask_i(mask_q[feed_slot_q][lane_tag[LaneTagW-1:0]]),
      .in_state_i    (lane_state),
      .in_elapsed_i  (elapsed_q[feed_slot_q]),
      .config_i      (active_config),
      .out_valid_o   (lane_out_valid),
      .out_tag_o     (lane_out_tag),
      .out_value_o   (lane_out_value),
      .out_weight_o  (lane_out_weight),
      .out_state_o   (lane_out_state),
      .out_excised_o (lane_out_excised),
      .out_masked_o  (lane_out_masked)
  );

  assign out_slot = lane_out_tag[LaneTagW];
  assign out_lane = lane_out_tag[LaneTagW-1:0];

  // Load read states and gather lane results into the slot's bank and the zero-DM sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_state_q <= '0;
      done_q <= '0;
      value_q <= '0;
      weight_q <= '0;
      sum_q <= '0;
      count_q <= '0;
      excised_q <= '0;
      masked_q <= '0;
    end else begin
      if (state_rvalid_i) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          lane_state_q[read_slot_q][lane] <= state_rpoison_i[lane] ? '0 : state_rdata_i[lane];
        end
      end
      if (feed_start) begin
        done_q[feed_slot_q] <= '0;
      end
      if ((phase_q == PhaseIdle) && in_accept && in_data_i.is_header) begin
        sum_q <= '0;
        count_q <= '0;
        excised_q <= '0;
        masked_q <= '0;
      end else if (lane_out_valid) begin
        lane_state_q[out_slot][out_lane] <= lane_out_state;
        done_q[out_slot] <= done_q[out_slot] + 1'b1;
        for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
          value_q[out_slot][sample][out_lane]  <= lane_out_value[sample];
          weight_q[out_slot][sample][out_lane] <= lane_out_weight[sample];
        end

        // Add to every grain's sums under its own select, because the grain number would fan
        // out through a long buffer tree to the sum select and the adds behind it
        for (int unsigned grain = 0; grain < SpanGrains; grain++) begin
          for (int unsigned sample = 0; sample < GrainSamples; sample ++) begin
            if (bank_select_q[out_slot][grain] && lane_out_weight[sample]) begin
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
  assign buffer_write_o = bank_q[write_slot_q] == BankWrite;
  assign buffer_addr_o = SpanAddrW'({
    bank_group_q[write_slot_q], bank_grain_q[write_slot_q], write_q
  });
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      buffer_wdata_o.value[lane]  = value_q[write_slot_q][write_q][lane];
      buffer_wdata_o.weight[lane] = weight_q[write_slot_q][write_q][lane];
    end
  end

  // Hand the finished span over
  assign span_o.header = header_q;
  assign span_o.header_only = header_only_q;
  assign span_o.grains = span_grains;
  assign span_o.last_group = last_group_q;
  assign span_sum_o = sum_q;
  assign span_count_o = count_q;

  assign counts_valid_o = phase_q == PhaseFinish;
  assign counts_beam_o = header_q.beam;
  assign counts_excised_o = excised_q;
  assign counts_masked_o = masked_q;

  // Check the sequencing and the slot stages
  `NSP_ASSERT(SamplesOfGrainInOrder,
              in_accept && !in_data_i.is_header |-> in_data_i.sample[2:0] == beat_q)
  `NSP_ASSERT(SpanEndsWithLastGroup,
              in_accept && !in_data_i.is_header && in_data_i.last |-> in_data_i.last_group)
  `NSP_ASSERT(SpanHeldUntilTaken, span_valid_o && !span_ready_i |=> span_valid_o)
  `NSP_ASSERT(IntakeReadyAhead, in_ready_o == intake_ready(ready_i, phase_q, buffer_free_i,
                                                           span_valid_o, collected_all_q,
                                                           input_full_q[fill_slot_q]))
  `NSP_ASSERT(FeedContiguous, lane_valid && !feed_last |=> lane_valid)
  `NSP_ASSERT(FeedOnlyFromFullInput, lane_valid |-> input_full_q[feed_slot_q])
  `NSP_ASSERT(ResultsForFlyingBank,
              lane_out_valid |-> (bank_q[out_slot] == BankFeed) || (bank_q[out_slot] == BankFlight))
  `NSP_ASSERT(
      ForwardedStatesArrived,
      lane_valid && same_q[feed_slot_q] && (bank_q[!feed_slot_q] == BankFlight) |-> done_q[!feed_slot_q] > feed_q)
  `NSP_ASSERT(ReadIntoEmptyBank, read_issue |-> bank_q[read_slot_q] == BankEmpty)
  `NSP_ASSERT(NoWriteDuringRead, store_req |-> !read_issue)
  `NSP_ASSERT(MaskAnswerExpected, mask_valid_i |-> bank_q[read_slot_q] == BankRead)
  `NSP_ASSERT(StateAnswerExpected,
              state_rvalid_i |-> state_pending_q && (bank_q[read_slot_q] == BankRead))
  `NSP_ASSERT(LaneConfigSteady,
              lane_valid || (bank_q != {Slots{BankEmpty}}) |-> phase_q != PhaseIdle)

endmodule
