// Boxcar search pipeline

`include "nsp_assert.svh"

module nsp_boxcar_core
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row contexts and item markers
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  logic         in_marker_i,
    input  item_t        in_item_i,
    input  row_context_t in_row_i,
    input  row_gains_t   in_gains_i,
    input  logic         allow_i,

    // Samples and rows inside the pipeline, for credit checks
    output logic [5:0] samples_in_flight_o,
    output logic [5:0] rows_in_flight_o,

    // Item markers and hits in stream order
    output logic                    event_valid_o,
    output logic                    event_marker_o,
    output logic                    event_header_only_o,
    output logic [   ItemSlotW-1:0] event_slot_o,
    output logic                    event_hit_o,
    output logic                    event_end_o,
    output logic [        RowW-1:0] event_row_o,
    output logic [LevelSampleW-1:0] event_sample_o,
    output logic [ WidthIndexW-1:0] event_width_o,
    output logic [        SnrW-1:0] event_snr_o,

    // Row results
    output logic              result_valid_o,
    output row_result_t       result_o,
    output logic        [3:0] result_misses_o,
    output logic              result_restart_o
);

  localparam int unsigned LaneLatency = 7;
  localparam int unsigned LaneStage = 8;
  localparam int unsigned CodeStage = LaneStage + LaneLatency;
  localparam int unsigned EventStage = CodeStage + 2;
  localparam int unsigned ResultStage = 21;
  localparam int unsigned LastStage = (EventStage > ResultStage) ? EventStage : ResultStage;
  localparam int unsigned ElapsedItemsW = 14;
  localparam int unsigned ShortSamples = 4;
  localparam logic [NumWidths-1:0][15:0] Heights = {
    16'd2048, 16'd2896, 16'd4096, 16'd5793, 16'd8192, 16'd11585, 16'd16384, 16'd23170, 16'd32768
  };

  // Sample information carried to the hit stage
  typedef struct packed {
    logic                            marker;
    logic                            header_only;
    logic [ItemSlotW-1:0]            slot;
    logic                            last_sample;
    logic                            last_row;
    logic [RowW-1:0]                 row;
    logic [LevelSampleW-1:0] sample;
    logic [SnrW-1:0]                 threshold;
    logic                            quiet;
  } info_t;

  // Row information carried to the result stage
  typedef struct packed {
    logic [ItemSlotW-1:0]     slot;
    logic [LevelW-1:0]        level;
    logic [OffsetW-1:0]       index;
    logic                     last;
    record_t                  record;
    tail_entry_t              current;
    logic                     restart;
    logic                     seed;
    logic [AverageShiftW-1:0] noise_shift;
    lagged_t                  lagged;
    logic                     lagged_update;
    logic                     noise_hold;
    logic                     settled;
  } row_info_t;

  // Issue register
  logic issue_valid_q;
  logic issue_marker_q;
  // The pipeline takes only the header and thresholds of the item
  /* verilator lint_off UNUSEDSIGNAL */
  item_t issue_item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  row_context_t issue_row_q;
  row_gains_t issue_gains_q;
  logic [LevelSampleW-1:0] issue_sample_q;
  logic issue_fire;
  logic issue_last_sample;
  logic [3:0] issue_samples_per_item;

  assign issue_samples_per_item = level_samples(issue_item_q.header.level);
  assign issue_last_sample = issue_marker_q ||
      (4'(issue_sample_q) == issue_samples_per_item - 4'd1);
  assign issue_fire = issue_valid_q && allow_i;
  assign in_ready_o = !issue_valid_q || (issue_fire && issue_last_sample);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q  <= 1'b0;
      issue_sample_q <= '0;
    end else if (in_valid_i && in_ready_o) begin
      issue_valid_q  <= 1'b1;
      issue_sample_q <= '0;
    end else if (issue_fire) begin
      if (issue_last_sample) begin
        issue_valid_q <= 1'b0;
      end
      issue_sample_q <= issue_sample_q + LevelSampleW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      issue_marker_q <= in_marker_i;
      issue_item_q <= in_item_i;
      issue_row_q <= in_row_i;
      issue_gains_q <= in_gains_i;
    end
  end

  // Stage 1: select the samples each window adds at this sample
  info_t info_q[1:LastStage];
  logic [LastStage:1] valid_q;
  row_info_t row_q[1:ResultStage];
  logic [ShortSamples-1:0][RowSampleW-1:0] short_1_q;
  logic [TailLanes-1:0][GrainSamples-1:0][RowSampleW-1:0] lane_1_q;
  logic [GrainSamples-1:0][RowSampleW-1:0] previous_1_q;
  gain_t [NumWidths-1:0] gain_q[1:LaneStage];
  logic [NumWidths-1:0] passed_q[1:LaneStage-1];
  logic [TailLanes-1:0] tail_poisoned_q[1:LaneStage-1];
  logic [RingLanes-1:0] ring_poisoned_q[1:LaneStage-1];
  logic [RingLanes-1:0][PrefixSumW-1:0] ring_sum_1_q;
  logic [WideWidths-1:0][PrefixSumW-1:0] wide_ring_q[1:6];
  logic [LevelW-1:0] level_q[1:LaneStage-1];
  logic [ElapsedW-1:0] elapsed_1_q;
  logic [CountW-1:0] lagged_count_q[1:3];
  logic [LaggedSumW-1:0] lagged_sum_q[1:6];
  logic signed [GrainW:0] settle_count_1_q;
  logic [ElapsedW-1:0] settle_samples_1_q;
  logic [SettleW-1:0] noise_settle_1_q;
  logic settling_1_q;

  always_ff @(posedge clk_i) begin
    logic [GrainW-1:0] elapsed_items;
    logic [ElapsedItemsW-1:0] items;
    ring_entry_t lagged;
    lagged_t next_lagged;
    logic lagged_poisoned;
    logic [CountW-1:0] lagged_count;
    int unsigned group;
    int unsigned samples;
    int unsigned sample;
    samples = 32'(issue_samples_per_item);
    sample  = 32'(issue_sample_q);
    info_q[1].marker <= issue_marker_q;
    info_q[1].header_only <= issue_item_q.header_only;
    info_q[1].slot <= issue_item_q.slot;
    info_q[1].last_sample <= issue_last_sample;
    info_q[1].last_row <= issue_row_q.last;
    info_q[1].row <= issue_row_q.row;
    info_q[1].sample <= issue_sample_q;
    info_q[1].threshold <= issue_item_q.threshold;
    info_q[1].quiet <= issue_row_q.restart;

    // Windows shorter than an item reach back into the previous item
    for (int unsigned back = 0; back < ShortSamples; back++) begin
      if (back <= sample) begin
        short_1_q[back] <= issue_row_q.current.samples[sample-back];
      end else begin
        short_1_q[back] <= issue_row_q.tail[0].samples[3'(samples+sample-back)];
      end
    end

    // A window of m items takes the current item up to this sample and the rest of item g - m
    for (int unsigned lane = 0; lane < TailLanes; lane++) begin
      for (int unsigned k = 0; k < GrainSamples; k++) begin
        if (k <= sample) begin
          lane_1_q[lane][k] <= issue_row_q.current.samples[k];
        end else begin
          lane_1_q[lane][k] <= issue_row_q.tail[lane].samples[k];
        end
      end
    end
    previous_1_q <= issue_row_q.tail[0].samples;
    for (int unsigned lane = 0; lane < RingLanes; lane++) begin
      ring_sum_1_q[lane] <= issue_row_q.ring[lane].sum;
    end
    for (int unsigned wide = 0; wide < WideWidths; wide++) begin
      wide_ring_q[1][wide] <= issue_row_q.ring[1+32'(issue_item_q.header.level)+wide].sum;
    end

    // Pick each width's gain, the aligned one at the item's last sample
    for (int unsigned index = 0; index < NumWidths; index++) begin
      group = (index + 32'(issue_item_q.header.level) <= 3) ? 0 :
          index + 32'(issue_item_q.header.level) - 3;
      if (index >= NarrowWidths) begin
        gain_q[1][index] <= issue_gains_q.gain[WideGainBase+index-NarrowWidths];
      end else if (issue_last_sample) begin
        gain_q[1][index] <= issue_gains_q.gain[2*group];
      end else begin
        gain_q[1][index] <= issue_gains_q.gain[2*group+1];
      end
    end
    passed_q[1] <= issue_gains_q.passed;
    tail_poisoned_q[1] <= issue_row_q.tail_poisoned;
    ring_poisoned_q[1] <= issue_row_q.ring_poisoned;
    level_q[1] <= issue_item_q.header.level;

    // Count level samples since the prime start through this sample, none before it
    elapsed_items = issue_item_q.elapsed;
    items = (elapsed_items >= GrainW'(1 << ElapsedItemsW) - GrainW'(1)) ? '1 :
        ElapsedItemsW'(elapsed_items);
    elapsed_1_q <= issue_item_q.before_prime ? '0 : (ElapsedW'(items) << (3 - issue_item_q.header.level))
        + ElapsedW'(issue_sample_q) + ElapsedW'(1);

    row_q[1].slot <= issue_item_q.slot;
    row_q[1].level <= issue_item_q.header.level;
    row_q[1].index <= issue_row_q.index;
    row_q[1].last <= issue_row_q.last;
    row_q[1].record <= issue_row_q.record;
    row_q[1].current <= issue_row_q.current;
    row_q[1].restart <= issue_row_q.restart;
    row_q[1].seed <= issue_row_q.seed;
    row_q[1].noise_shift <= issue_item_q.noise_shift;

    // Take the lagged item's sum and count from the widest window's prefix and the stored one
    lagged = issue_row_q.ring[WideRingBase+32'(issue_item_q.header.level)];
    lagged_poisoned = issue_row_q.ring_poisoned[WideRingBase+32'(issue_item_q.header.level)];
    lagged_count = CountW'(lagged.count) - issue_row_q.record.lagged.count;
    lagged_sum_q[1]   <= LaggedSumW'(lagged.sum) - issue_row_q.record.lagged.sum;
    lagged_count_q[1] <= lagged_count;
    next_lagged.poisoned = lagged_poisoned;
    next_lagged.count = CountW'(lagged.count);
    next_lagged.sum = LaggedSumW'(lagged.sum);
    row_q[1].lagged <= next_lagged;
    row_q[1].lagged_update <= lagged_count != '0 && !lagged_poisoned &&
        !issue_row_q.record.lagged.poisoned;

    // Count the lagged item's place in the noise settle span, 1 for its first item
    settle_count_1_q <= (GrainW + 1)'(issue_item_q.elapsed) -
        (GrainW + 1)'(issue_item_q.settle_start);
    noise_settle_1_q <= issue_item_q.noise_settle;
    settle_samples_1_q <= issue_item_q.settle_samples;
    settling_1_q <= issue_item_q.settling;
  end

  // Stage 2: ramp the noise shift over the settle span and hold the estimate before it
  logic [AverageShiftW-1:0] ramped_shift_2;
  logic noise_hold_2;
  logic settled_2;

  always_comb begin
    logic [AverageShiftW-1:0] ramp;
    logic signed [GrainW:0] span;
    logic in_span;
    span = signed'((GrainW + 1)'(1) << noise_settle_1_q);
    ramp = '0;
    for (int unsigned bit_index = 1; bit_index <= AverageShiftMax; bit_index++) begin
      if (settle_count_1_q[bit_index]) begin
        ramp = AverageShiftW'(bit_index);
      end
    end
    in_span = noise_settle_1_q != '0 && settle_count_1_q <= span;
    ramped_shift_2 = row_q[1].noise_shift;
    noise_hold_2 = 1'b0;
    settled_2 = 1'b1;
    if (settling_1_q) begin
      noise_hold_2 = settle_count_1_q <= 0;
      settled_2 = noise_settle_1_q == '0 || settle_count_1_q > span;
      if (!noise_hold_2 && in_span && ramp < row_q[1].noise_shift) begin
        ramped_shift_2 = ramp;
      end
    end
  end

  // Stages 2 to 4: sum the lanes, the previous item and the short windows
  logic [TailLanes-1:0][3:0][BoxW-1:0] lane_pairs_2_q;
  logic [TailLanes-1:0][1:0][BoxW-1:0] lane_quads_3_q;
  logic [TailLanes-1:0][BoxW-1:0] lane_4_q;
  logic [3:0][BoxW-1:0] previous_pairs_2_q;
  logic [1:0][BoxW-1:0] previous_quads_3_q;
  logic [BoxW-1:0] previous_4_q;
  logic [2:0][BoxW-1:0] short_q[2:4];
  logic [1:0][BoxW-1:0] short_pairs_2_q;
  logic [TailLanes-1:2][BoxW-1:0] base_q[2:4];

  function automatic logic [BoxW-1:0] widen(logic [RowSampleW-1:0] value);
    return BoxW'(signed'(value));
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < TailLanes; lane++) begin
      for (int unsigned index = 0; index < 4; index++) begin
        lane_pairs_2_q[lane][index] <= widen(lane_1_q[lane][2*index]) +
            widen(lane_1_q[lane][2*index+1]);
      end
    end
    for (int unsigned index = 0; index < 4; index++) begin
      previous_pairs_2_q[index] <= widen(previous_1_q[2*index]) + widen(previous_1_q[2*index+1]);
    end
    for (int unsigned index = 0; index < 2; index++) begin
      short_pairs_2_q[index] <= widen(short_1_q[2*index]) + widen(short_1_q[2*index+1]);
    end
    short_q[2] <= '0;
    short_q[2][0] <= widen(short_1_q[0]);

    // Window sums of four items or more start from the prefix difference
    for (int unsigned lane = 2; lane < TailLanes; lane++) begin
      base_q[2][lane] <= BoxW'(row_q[1].record.sum - ring_sum_1_q[lane-2]);
    end

    for (int unsigned lane = 0; lane < TailLanes; lane++) begin
      for (int unsigned index = 0; index < 2; index++) begin
        lane_quads_3_q[lane][index] <= lane_pairs_2_q[lane][2*index] +
            lane_pairs_2_q[lane][2*index+1];
      end
    end
    for (int unsigned index = 0; index < 2; index++) begin
      previous_quads_3_q[index] <= previous_pairs_2_q[2*index] + previous_pairs_2_q[2*index+1];
    end
    short_q[3] <= short_q[2];
    short_q[3][1] <= short_pairs_2_q[0];
    short_q[3][2] <= short_pairs_2_q[0] + short_pairs_2_q[1];
    base_q[3] <= base_q[2];

    for (int unsigned lane = 0; lane < TailLanes; lane++) begin
      lane_4_q[lane] <= lane_quads_3_q[lane][0] + lane_quads_3_q[lane][1];
    end
    previous_4_q <= previous_quads_3_q[0] + previous_quads_3_q[1];
    short_q[4] <= short_q[3];
    base_q[4] <= base_q[3];
  end

  // Stage 5: place every narrow width, adding the base of windows longer than two items
  logic [NarrowWidths-1:0][BoxW-1:0] narrow_q[5:7];

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < NarrowWidths; index++) begin
      for (int unsigned at = 0; at < NumLevels; at++) begin
        if (level_q[4] == LevelW'(at)) begin
          if (index + at < 3) begin
            narrow_q[5][index] <= short_q[4][index%3];
          end else if (index + at == 3) begin
            narrow_q[5][index] <= lane_4_q[0];
          end else if (index + at == 4) begin
            narrow_q[5][index] <= lane_4_q[1] + previous_4_q;
          end else begin
            narrow_q[5][index] <= lane_4_q[(index+at-3)%TailLanes] +
                base_q[4][(index+at-3)%TailLanes];
          end
        end
      end
    end
    narrow_q[6] <= narrow_q[5];
    narrow_q[7] <= narrow_q[6];
  end

  // Stage 2: delay the sample count since the prime start, less nsp_rfi's settle span after a
  // PRIME, because a window must not read samples cleaned while nsp_rfi settled
  logic [ElapsedW-1:0] elapsed_q[2:7];

  always_ff @(posedge clk_i) begin
    elapsed_q[2] <= (elapsed_1_q > settle_samples_1_q) ? elapsed_1_q - settle_samples_1_q : '0;
    for (int unsigned stage = 3; stage <= 7; stage++) begin
      elapsed_q[stage] <= elapsed_q[stage-1];
    end
  end

  // Stages 6 and 7: the prefix at the end of the item and the wide windows
  logic [PrefixSumW-1:0] prefix_sum_6_q;
  logic [PrefixCountW-1:0] prefix_count_6_q;
  logic [WideWidths-1:0][BoxW-1:0] wide_7_q;
  logic [BoxW-1:0] item_sum;

  // The item sum is the one-item window at the item's last sample
  assign item_sum = narrow_q[5][3-32'(row_q[5].level)];

  always_ff @(posedge clk_i) begin
    prefix_sum_6_q   <= row_q[5].record.sum + PrefixSumW'(item_sum);
    prefix_count_6_q <= row_q[5].record.count + PrefixCountW'(row_q[5].current.count);
    for (int unsigned wide = 0; wide < WideWidths; wide++) begin
      wide_7_q[wide] <= BoxW'(prefix_sum_6_q - wide_ring_q[6][wide]);
    end
    for (int unsigned stage = 2; stage <= 6; stage++) begin
      wide_ring_q[stage] <= wide_ring_q[stage-1];
    end
  end

  // Stage 8: numerators, gains and the search decision of every width
  // The decision reads only the mean and restart fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [NumWidths-1:0][NumeratorW-1:0] numerator_8_q;
  logic [NumWidths-1:0] searched_8_q;
  logic [3:0] misses_8_q;
  logic [3:0] misses_q[9:ResultStage];

  always_ff @(posedge clk_i) begin
    int unsigned width;
    int unsigned samples;
    int unsigned sample;
    int unsigned back;
    int unsigned lane;
    logic [BoxW-1:0] box;
    logic passed;
    logic withheld;
    logic eligible;
    logic poisoned;
    logic aligned;
    logic [3:0] misses;
    logic [8:0] limit;
    record_t record;
    sample = 32'(info_q[7].sample);
    record = row_q[7].record;
    misses = '0;
    if (row_q[7].restart) begin
      limit = '0;
    end else if (record.restart == NoRestart) begin
      limit = '1;
    end else begin
      limit = 9'(record.restart) + 9'd1;
    end

    // A window is poisoned by any tail entry, previous item or prefix that it reads. The lanes
    // and reaches are constants per level, so the level selects among them.
    for (int unsigned index = 0; index < NumWidths; index++) begin
      width = 1 << index;
      if (index < NarrowWidths) begin
        box = narrow_q[7][index%NarrowWidths];
      end else begin
        box = wide_7_q[(index-NarrowWidths)%WideWidths];
      end
      back = 0;
      poisoned = 1'b0;
      for (int unsigned at = 0; at < NumLevels; at++) begin
        if (level_q[7] == LevelW'(at)) begin
          samples = 8 >> at;
          aligned = sample == samples - 1;
          if (index >= NarrowWidths) begin
            back = (width >> (3 - at)) - 1;
            poisoned = ring_poisoned_q[7][(index-NarrowWidths+1+at)%RingLanes] || !aligned;
          end else begin
            back = (width - 1 > sample) ? (width - 1 - sample + samples - 1) >> (3 - at) : 0;
            if (width < samples) begin
              poisoned = !aligned && tail_poisoned_q[7][0];
            end else begin
              lane = (index + at - 3) % TailLanes;
              poisoned = !aligned && tail_poisoned_q[7][lane];
              if (lane == 1) begin
                poisoned = poisoned || tail_poisoned_q[7][0];
              end
              if (lane >= 2) begin
                poisoned = poisoned || ring_poisoned_q[7][(lane+RingLanes-2)%RingLanes];
              end
            end
          end
        end
      end
      passed   = passed_q[7][index];
      withheld = 9'(back) > limit;
      eligible = elapsed_q[7] >= ElapsedW'(info_q[7].row) + ElapsedW'(width) && row_q[7].settled;
      numerator_8_q[index] <= (NumeratorW'(signed'(box)) <<< 8) -
          (NumeratorW'(signed'(record.mean)) <<< index);
      searched_8_q[index] <= passed && !withheld && eligible && !poisoned && !row_q[7].restart;
      if (!passed || withheld) begin
        misses = misses + 4'd1;
      end
    end
    misses_8_q <= misses;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 9 to the code stage: one S/N lane per width, all fed every sample
  logic [NumWidths-1:0][SnrW-1:0] code;
  logic [NumWidths-1:0] code_zero;
  logic [NumWidths-1:0] searched_q[9:CodeStage];

  for (genvar index = 0; index < NumWidths; index++) begin : gen_lane
    nsp_boxcar_snr #(
        .Height(Heights[index])
    ) u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(valid_q[8] && !info_q[8].marker),
        .numerator_i(numerator_8_q[index]),
        .gain_i(gain_q[LaneStage][index]),
        .code_o(code[index]),
        .zero_o(code_zero[index])
    );
  end

  always_ff @(posedge clk_i) begin
    searched_q[9] <= searched_8_q;
    for (int unsigned stage = 10; stage <= CodeStage; stage++) begin
      searched_q[stage] <= searched_q[stage-1];
    end
  end

  // Two stages: pick the best width reaching the threshold, the narrower on equal S/N
  typedef struct packed {
    logic                   ok;
    logic [SnrW-1:0]        code;
    logic [WidthIndexW-1:0] width;
  } pick_t;

  function automatic pick_t better(pick_t narrow, pick_t wide);
    if (narrow.ok && (!wide.ok || narrow.code >= wide.code)) begin
      return narrow;
    end
    return wide;
  endfunction

  pick_t [2:0] pick_q;
  pick_t best_q;

  always_ff @(posedge clk_i) begin
    pick_t [NumWidths-1:0] picks;
    for (int unsigned index = 0; index < NumWidths; index++) begin
      picks[index].ok = valid_q[CodeStage] && !info_q[CodeStage].marker &&
          searched_q[CodeStage][index] && !code_zero[index] &&
          code[index] >= info_q[CodeStage].threshold;
      picks[index].code = code[index];
      picks[index].width = WidthIndexW'(index);
    end
    pick_q[0] <= better(better(picks[0], picks[1]), better(picks[2], picks[3]));
    pick_q[1] <= better(better(picks[4], picks[5]), better(picks[6], picks[7]));
    pick_q[2] <= picks[8];
    best_q <= better(better(pick_q[0], pick_q[1]), pick_q[2]);
  end

  // Stages 3 to 21: update the noise estimate
  logic [MeanW-1:0] mean_q[11:ResultStage];
  logic [MeanW-1:0] new_mean;
  logic [VarianceW-1:0] variance_21_q;

  nsp_boxcar_noise u_noise (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .count_valid_i(valid_q[3]),
      .count_i(lagged_count_q[3]),
      .item_sum_i(BoxW'(signed'(lagged_sum_q[6]))),
      .mean_i(row_q[6].record.mean),
      .level_i(row_q[6].level),
      .mean_shift_i(row_q[7].noise_shift),
      .mean_base_i(row_q[9].record.mean),
      .clip_variance_i(row_q[16].record.variance),
      .variance_i(row_q[17].record.variance),
      .variance_shift_i(row_q[18].noise_shift),
      .variance_base_i(row_q[20].record.variance),
      .mean_o(new_mean),
      .variance_o(variance_21_q)
  );

  always_ff @(posedge clk_i) begin
    mean_q[11] <= new_mean;
    for (int unsigned stage = 12; stage <= ResultStage; stage++) begin
      mean_q[stage] <= mean_q[stage-1];
    end
  end

  // Carry information down the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[1] <= issue_fire;
      for (int unsigned stage = 2; stage <= LastStage; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned stage = 2; stage <= LastStage; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= ResultStage; stage++) begin
      row_q[stage] <= row_q[stage-1];
    end
    row_q[2].noise_shift <= ramped_shift_2;
    row_q[2].noise_hold <= noise_hold_2;
    row_q[2].settled <= settled_2;
    for (int unsigned stage = 2; stage <= LaneStage - 1; stage++) begin
      tail_poisoned_q[stage] <= tail_poisoned_q[stage-1];
      ring_poisoned_q[stage] <= ring_poisoned_q[stage-1];
      level_q[stage] <= level_q[stage-1];
      passed_q[stage] <= passed_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= LaneStage; stage++) begin
      gain_q[stage] <= gain_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= 3; stage++) begin
      lagged_count_q[stage] <= lagged_count_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= 6; stage++) begin
      lagged_sum_q[stage] <= lagged_sum_q[stage-1];
    end
    misses_q[9] <= misses_8_q;
    for (int unsigned stage = 10; stage <= ResultStage; stage++) begin
      misses_q[stage] <= misses_q[stage-1];
    end
  end

  // Form the row result
  logic [  PrefixSumW-1:0] prefix_sum_q  [7:ResultStage];
  logic [PrefixCountW-1:0] prefix_count_q[7:ResultStage];

  always_ff @(posedge clk_i) begin
    prefix_sum_q[7]   <= prefix_sum_6_q;
    prefix_count_q[7] <= prefix_count_6_q;
    for (int unsigned stage = 8; stage <= ResultStage; stage++) begin
      prefix_sum_q[stage]   <= prefix_sum_q[stage-1];
      prefix_count_q[stage] <= prefix_count_q[stage-1];
    end
  end

  // The result stage does not need the seed flag
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    row_info_t row;
    logic [8:0] next;
    logic update;
    row = row_q[ResultStage];
    result_o = '0;
    result_o.slot = row.slot;
    result_o.level = row.level;
    result_o.index = row.index;
    result_o.last = row.last;
    result_o.current = row.current;
    result_o.ring.sum = prefix_sum_q[ResultStage];
    result_o.ring.count = prefix_count_q[ResultStage];
    result_o.record.sum = prefix_sum_q[ResultStage];
    result_o.record.count = prefix_count_q[ResultStage];
    result_o.record.previous = row.current;

    // A restart begins a new prefix, before which every lagged item reads as empty
    result_o.record.lagged = row.restart ? '0 : row.lagged;
    update = row.lagged_update && !row.restart && !row.noise_hold;
    result_o.record.mean = update ? mean_q[ResultStage] : row.record.mean;
    result_o.record.variance = update ? variance_21_q : row.record.variance;
    next = 9'(row.record.restart) + 9'd1;
    if (row.restart) begin
      result_o.record.restart = '0;
    end else if (row.record.restart == NoRestart || next >= (9'd32 << row.level)) begin
      result_o.record.restart = NoRestart;
    end else begin
      result_o.record.restart = RestartW'(next);
    end
    result_restart_o = result_o.record.restart != NoRestart;
    result_misses_o  = misses_q[ResultStage];
  end
  /* verilator lint_on UNUSEDSIGNAL */
  assign result_valid_o = valid_q[ResultStage] && !info_q[ResultStage].marker &&
      info_q[ResultStage].last_sample;

  // Emit markers and hits
  assign event_valid_o = valid_q[EventStage];
  assign event_marker_o = info_q[EventStage].marker;
  assign event_header_only_o = info_q[EventStage].header_only;
  assign event_slot_o = info_q[EventStage].slot;
  assign event_hit_o = best_q.ok && !info_q[EventStage].quiet;
  assign event_end_o = !info_q[EventStage].marker && info_q[EventStage].last_sample &&
      info_q[EventStage].last_row;
  assign event_row_o = info_q[EventStage].row;
  assign event_sample_o = info_q[EventStage].sample;
  assign event_width_o = best_q.width;
  assign event_snr_o = best_q.code;

  // Count what is inside the pipeline
  logic [5:0] samples_q;

  logic [5:0] rows_q;
  logic row_enter;
  assign row_enter = issue_fire && !issue_marker_q && issue_last_sample;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_q <= '0;
      rows_q <= '0;
    end else begin
      samples_q <= samples_q + 6'(issue_fire) - 6'(event_valid_o);
      rows_q <= rows_q + 6'(row_enter) - 6'(result_valid_o);
    end
  end
  assign samples_in_flight_o = samples_q;
  assign rows_in_flight_o = rows_q;

  `NSP_ASSERT(SamplesBounded, samples_q <= 6'(EventStage))
  `NSP_ASSERT(RowsBounded, rows_q <= 6'(ResultStage))
  `NSP_ASSERT_KNOWN(EventValidKnown, event_valid_o)
  `NSP_ASSERT_KNOWN(ResultValidKnown, result_valid_o)

endmodule
