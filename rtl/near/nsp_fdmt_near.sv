// Near transform engine

`include "nsp_assert.svh"

module nsp_fdmt_near
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_fdmt_near_pkg::*;
#(
`ifdef NSP_REDUCED
    parameter int unsigned LevelWordsLog2 = 15
`else
    parameter int unsigned LevelWordsLog2 = 21
`endif
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input config_t [NumEpochs-1:0] config_i,

    input  logic init_i,
    output logic init_done_o,

    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  ladder_beat_t in_data_i,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output row_beat_t out_data_o,

    output plan_read_t  plan_read_o,
    input  logic        plan_ready_i,
    input  logic        plan_valid_i,
    input  plan_entry_t plan_data_i,

    output logic         error_valid_o,
    input  logic         error_ready_i,
    output error_event_t error_o
);

  // Geometry
  localparam int unsigned SampleDepth = NumLevels << LevelWordsLog2;
  localparam int unsigned SampleAddrW = LevelWordsLog2 + 2;
  localparam int unsigned CountAddrW = SampleAddrW + 1;
  localparam int unsigned SlotW = LevelWordsLog2 + 1;
  localparam int unsigned ProductW = PlanRowW + RatioW;
  localparam int unsigned GroupDepth = MaxDelay;
  localparam int unsigned GroupAddrW = $clog2(GroupDepth);
  localparam int unsigned BlockW = ChannelW - $clog2(NearChannels) + 1;
  localparam int unsigned StepW = 4;
  localparam int unsigned AgeW = 14;
  localparam int unsigned WordSamples = 4;
  localparam int unsigned WindowSamples = 3 * WordSamples;
  localparam int unsigned PositionW = 13;
  localparam int unsigned CountSlotW = 9;
  localparam int unsigned StageCountW = 4;
  localparam int unsigned TailW = PlanBaseW + 1;
  localparam int unsigned SampleWordW = WordSamples * ValueW;

  // Each row runs a fixed schedule of 16 steps (split, buffer reads, position read, three tail
  // word reads, add, commit), and each high-half row of a merge then a schedule of 12 steps that
  // appends the item to its tail. The history RAMs are single-port and answer 3 cycles after a read.
  localparam logic [StepW-1:0] RowLastStep = 4'd15;
  localparam logic [StepW-1:0] HistoryLastStep = 4'd11;

  typedef struct packed {
    logic [PlanRowW-1:0]  lag;
    logic [PlanBaseW-1:0] offset;
  } group_entry_t;

  typedef enum logic [2:0] {
    StIdle,
    StHeader,
    StLoad,
    StSetup,
    StScan,
    StClose,
    StRow,
    StHistory
  } state_e;

  // Sequencer state
  state_e state_q;
  logic [StepW-1:0] step_q;
  item_header_t header_q;
  logic header_only_q;
  logic [LevelW-1:0] level_q;
  logic [3:0] channels_log2_q;
  logic plan_bank_q;
  logic [BlockW-1:0] blocks_q;
  logic [BlockW-1:0] block_q;
  logic [AgeW-1:0] age_q;
  logic [SampleAddrW-1:0] region_base_q;
  logic [SampleAddrW-1:0] share_q;
  logic [StageW-1:0] stage_q;
  logic [5:0] sub_q;
  logic [PlanRowW-1:0] dt_q;
  logic [StageCountW:0] beats_q;

  // Item constants
  logic [StageCountW-1:0] samples;
  logic [1:0] samples_log2;
  logic [StageCountW:0] item_beats;
  logic init_done;

  assign samples = StageCountW'(GrainSamples >> level_q);
  assign samples_log2 = 2'(3 - level_q);
  assign item_beats = {samples, 1'b0};

  // Stage-0 channels of the block
  logic [NearChannels-1:0][GrainSamples-1:0][ValueW-1:0] channel_value_q;
  logic [NearChannels-1:0][CountW-1:0] channel_count_q;

  // Merge context
  cache_entry_t merge_q;
  // Only the buffer offset and low row of each half are read
  /* verilator lint_off UNUSEDSIGNAL */
  cache_entry_t high_q;
  cache_entry_t low_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PlanRowW-1:0] group_first_q;
  logic [PlanRowW-1:0] group_high_q;
  logic [PlanRowW-1:0] group_lag_q;
  logic [PlanBaseW-1:0] group_offset_q;
  logic [PlanRowW-1:0] groups_q;
  logic [PlanRowW-1:0] group_index_q;

  // Row datapath
  logic [ProductW-1:0] product_q;
  logic [PlanRowW-1:0] row_high_q;
  logic [PlanRowW-1:0] row_low_q;
  row_entry_t low_row_q;
  row_entry_t high_row_q;
  logic [PlanRowW-1:0] words_q;
  logic [SampleAddrW-1:0] tail_q;
  logic region_ok_q;
  logic [PositionW-1:0] position_q;
  logic position_poison_q;
  logic [PositionW-1:0] start_q;
  logic [PlanRowW-1:0] item_lag_q;
  logic signed [SlotW+1:0] slot_q;
  logic [2:0][SampleWordW-1:0] window_word_q;
  logic [2:0] window_poison_q;
  logic [CountSlotW-1:0] history_count_q;
  logic history_count_poison_q;
  row_entry_t result_q;
  logic result_error_q;
  error_kind_e result_kind_q;

  // Item constants derived per level
  logic [PositionW-1:0] buffer_samples;
  logic [1:0] slot_shift;
  logic [1:0] slot_step;
  logic [SlotW:0] slot_modulus;

  assign buffer_samples = PositionW'({words_q, 2'b00});
  assign slot_shift = (level_q == 2'd2) ? 2'd1 : 2'd2;
  assign slot_step = (level_q == 2'd0) ? 2'd2 : 2'd1;
  assign slot_modulus = (level_q == 2'd2) ? (SlotW + 1)'({words_q, 1'b0}) : (SlotW + 1)'(words_q);

  // Input acceptance
  logic enter_load;
  logic load_done;
  logic in_accept;
  logic header_accept;
  logic beat_accept;
  // Only the beam count, channel count and plan bank of the epoch are read
  /* verilator lint_off UNUSEDSIGNAL */
  config_t item_config;
  /* verilator lint_on UNUSEDSIGNAL */

  assign item_config = config_i[in_data_i.header.epoch];
  assign in_ready_o = init_done && ((state_q == StIdle) || (state_q == StLoad && beats_q != item_beats));
  assign in_accept = in_valid_i && in_ready_o;
  assign header_accept = in_accept && state_q == StIdle;
  assign beat_accept = in_accept && state_q == StLoad;

  // Plan entries of the block
  logic plan_done;
  logic [CacheIndexW-1:0] high_index;
  logic [CacheIndexW-1:0] low_index;
  cache_entry_t merge_entry;
  cache_entry_t high_entry;
  cache_entry_t low_entry;

  assign high_index = (stage_q == 3'd1) ? '0 : cache_index(stage_q - 3'd1, {sub_q[4:0], 1'b0});
  assign low_index  = (stage_q == 3'd1) ? '0 : cache_index(stage_q - 3'd1, {sub_q[4:0], 1'b1});

  nsp_fdmt_near_plan u_plan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(enter_load),
      .channels_log2_i(channels_log2_q),
      .block_i(block_q),
      .level_i(level_q),
      .bank_i(plan_bank_q),
      .done_o(plan_done),
      .plan_read_o(plan_read_o),
      .plan_ready_i(plan_ready_i),
      .plan_valid_i(plan_valid_i),
      .plan_data_i(plan_data_i),
      .merge_index_i(cache_index(stage_q, sub_q)),
      .high_index_i(high_index),
      .low_index_i(low_index),
      .merge_o(merge_entry),
      .high_o(high_entry),
      .low_o(low_entry)
  );

  // Row split by the merge ratio
  logic [ProductW-1:0] product_rounded;
  logic [PlanRowW-1:0] split_high;
  logic [PlanRowW-1:0] split_low;
  logic [PlanRowW-1:0] split_group;

  assign product_rounded = product_q + ProductW'(1 << (RatioW - 1));
  assign split_high = PlanRowW'(product_rounded >> RatioW);
  assign split_low = dt_q - split_high;
  assign split_group = (stage_q == 3'd1) ? '0 : split_high;

  // Group table of the merge
  logic group_write;
  logic [GroupAddrW-1:0] group_write_addr;
  group_entry_t group_write_data;
  logic group_read;
  logic [GroupAddrW-1:0] group_read_addr;
  group_entry_t group_read_data;

  nsp_ram_1r1w #(
      .Width($bits(group_entry_t)),
      .Depth(GroupDepth)
  ) u_group_ram (
      .clk_i(clk_i),
      .write_i(group_write),
      .write_addr_i(group_write_addr),
      .write_data_i(group_write_data),
      .read_i(group_read),
      .read_addr_i(group_read_addr),
      .read_data_o(group_read_data)
  );

  // Stage buffers, written by odd and even stages in turn
  logic [1:0] buffer_write;
  logic [BufferAddrW-1:0] buffer_write_addr;
  logic buffer_read;
  logic [BufferAddrW-1:0] buffer_read_addr;
  row_entry_t buffer_read_data[2];
  row_entry_t source_row;
  logic source_select;

  for (genvar index = 0; index < 2; index++) begin : gen_buffer
    nsp_ram_1r1w #(
        .Width($bits(row_entry_t)),
        .Depth(BufferDepth)
    ) u_buffer_ram (
        .clk_i(clk_i),
        .write_i(buffer_write[index]),
        .write_addr_i(buffer_write_addr),
        .write_data_i(result_q),
        .read_i(buffer_read),
        .read_addr_i(buffer_read_addr),
        .read_data_o(buffer_read_data[index])
    );
  end

  assign source_select = !stage_q[0];
  assign source_row = buffer_read_data[source_select];

  // Channel rows of stage 0
  row_entry_t high_channel;
  row_entry_t low_channel;

  assign high_channel.value = channel_value_q[{sub_q, 1'b0}];
  assign high_channel.count = channel_count_q[{sub_q, 1'b0}];
  assign low_channel.value  = channel_value_q[{sub_q, 1'b1}];
  assign low_channel.count  = channel_count_q[{sub_q, 1'b1}];

  // Tail of the current group
  logic [PlanRowW-1:0] entry_words;
  logic [TailW-1:0] entry_tail;
  logic entry_region_ok;

  assign entry_words = (group_read_data.lag + PlanRowW'(3)) >> 2;
  assign entry_tail = TailW'(merge_q.base) + TailW'(group_read_data.offset);
  assign entry_region_ok = (TailW + 1)'(entry_tail) + (TailW + 1)'(entry_words)
      <= (TailW + 1)'(share_q);

  // History store ports
  logic sample_req;
  logic sample_write;
  logic [SampleAddrW-1:0] sample_addr;
  logic [SampleWordW-1:0] sample_wdata;
  logic sample_rvalid;
  logic [SampleWordW-1:0] sample_rdata;
  logic sample_rpoison;
  logic count_req;
  logic count_write;
  logic [CountAddrW-1:0] count_addr;
  logic [CountSlotW-1:0] count_wdata;
  logic count_rvalid;
  logic [CountSlotW-1:0] count_rdata;
  logic count_rpoison;
  logic position_req;
  logic position_write;
  logic [SampleAddrW-1:0] position_addr;
  logic [PositionW-1:0] position_wdata;
  logic position_rvalid;
  logic [PositionW-1:0] position_rdata;
  logic position_rpoison;

  nsp_fdmt_near_store #(
      .SampleDepth(SampleDepth)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(init_done),
      .sample_req_i(sample_req),
      .sample_write_i(sample_write),
      .sample_addr_i(sample_addr),
      .sample_wdata_i(sample_wdata),
      .sample_rvalid_o(sample_rvalid),
      .sample_rdata_o(sample_rdata),
      .sample_rpoison_o(sample_rpoison),
      .count_req_i(count_req),
      .count_write_i(count_write),
      .count_addr_i(count_addr),
      .count_wdata_i(count_wdata),
      .count_rvalid_o(count_rvalid),
      .count_rdata_o(count_rdata),
      .count_rpoison_o(count_rpoison),
      .position_req_i(position_req),
      .position_write_i(position_write),
      .position_addr_i(position_addr),
      .position_wdata_i(position_wdata),
      .position_rvalid_o(position_rvalid),
      .position_rdata_o(position_rdata),
      .position_rpoison_o(position_rpoison)
  );

  assign init_done_o = init_done;

  // Word positions in the tail
  logic history_used;
  logic [PlanRowW-1:0] word_first;
  logic [PlanRowW-1:0] word_second;
  logic [PlanRowW-1:0] word_third;
  logic [PlanRowW-1:0] word_write;
  logic [PlanRowW-1:0] word_write_next;
  logic [SampleAddrW-1:0] tail_addr;
  logic [PositionW:0] position_next;
  logic [PositionW:0] position_wrapped;

  assign history_used = words_q != '0 && region_ok_q;
  assign word_first = PlanRowW'(start_q >> 2);
  assign word_second = (word_first + 1'b1 == words_q) ? '0 : word_first + 1'b1;
  assign word_third = (word_second + 1'b1 == words_q) ? '0 : word_second + 1'b1;
  assign word_write = PlanRowW'(position_q >> 2);
  assign word_write_next = (word_write + 1'b1 == words_q) ? '0 : word_write + 1'b1;
  assign tail_addr = region_base_q + tail_q;
  assign position_next = (PositionW + 1)'(position_q) + (PositionW + 1)'(samples);
  assign position_wrapped = (position_next >= (PositionW + 1)'(buffer_samples))
      ? position_next - (PositionW + 1)'(buffer_samples) : position_next;

  // Drive the history store
  always_comb begin
    sample_req = 1'b0;
    sample_write = 1'b0;
    sample_addr = tail_addr;
    sample_wdata = high_row_q.value[3:0];
    count_req = 1'b0;
    count_write = 1'b0;
    count_addr = {tail_addr, 1'b0} + CountAddrW'(slot_q);
    count_wdata = CountSlotW'(high_row_q.count);
    position_req = 1'b0;
    position_write = 1'b0;
    position_addr = tail_addr;
    position_wdata = (position_wrapped >= (PositionW + 1)'(buffer_samples))
        ? PositionW'(position_wrapped - (PositionW + 1)'(buffer_samples))
        : PositionW'(position_wrapped);
    if (state_q == StRow && history_used) begin
      unique case (step_q)
        4'd3: position_req = 1'b1;
        4'd8: begin
          sample_req  = 1'b1;
          sample_addr = tail_addr + SampleAddrW'(word_first);
        end
        4'd9: begin
          sample_req  = 1'b1;
          sample_addr = tail_addr + SampleAddrW'(word_second);
        end
        4'd10: begin
          sample_req  = 1'b1;
          sample_addr = tail_addr + SampleAddrW'(word_third);
          count_req   = item_lag_q != '0;
        end
        default: ;
      endcase
    end
    if (state_q == StHistory && history_used) begin
      unique case (step_q)
        4'd2: position_req = 1'b1;
        4'd6: begin
          sample_req = 1'b1;
          sample_write = level_q != 2'd2;
          sample_addr = tail_addr + SampleAddrW'(word_write);
          count_req = 1'b1;
          count_write = 1'b1;
          count_addr = {tail_addr, 1'b0} + CountAddrW'(position_q >> slot_shift);
          position_req = 1'b1;
          position_write = 1'b1;
        end
        4'd7: begin
          sample_req   = level_q == 2'd0;
          sample_write = 1'b1;
          sample_addr  = tail_addr + SampleAddrW'(word_write_next);
          sample_wdata = high_row_q.value[7:4];
        end
        4'd9: begin
          sample_req   = level_q == 2'd2;
          sample_write = 1'b1;
          sample_addr  = tail_addr + SampleAddrW'(word_write);
          sample_wdata = sample_rpoison ? '0 : sample_rdata;
          if (position_q[1]) begin
            sample_wdata[2*ValueW+:2*ValueW] = high_row_q.value[1:0];
          end else begin
            sample_wdata[0+:2*ValueW] = high_row_q.value[1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // Drive the group table and stage buffers
  always_comb begin
    group_write = 1'b0;
    group_write_addr = GroupAddrW'(group_high_q - group_first_q);
    group_write_data = '{lag: group_lag_q, offset: group_offset_q};
    group_read = 1'b0;
    group_read_addr = GroupAddrW'(split_group - group_first_q);
    buffer_read = 1'b0;
    buffer_read_addr = BufferAddrW'(low_q.offset) + BufferAddrW'(split_low - low_q.low_row);
    buffer_write = '0;
    buffer_write_addr = merge_q.offset + BufferAddrW'(dt_q - merge_q.low_row);
    unique case (state_q)
      StScan:
      group_write = step_q == 4'd1 && dt_q != merge_q.low_row && split_group != group_high_q;
      StClose: group_write = 1'b1;
      StRow: begin
        if (step_q == 4'd1) begin
          group_read  = 1'b1;
          buffer_read = stage_q != 3'd1;
        end
        if (step_q == 4'd2) begin
          buffer_read = stage_q != 3'd1;
          buffer_read_addr = BufferAddrW'(high_q.offset) + BufferAddrW'(row_high_q - high_q.low_row);
        end
        if (step_q == RowLastStep && stage_q != 3'd6) begin
          buffer_write[stage_q[0]] = 1'b1;
        end
      end
      StHistory: begin
        if (step_q == 4'd0) begin
          group_read = 1'b1;
          group_read_addr = GroupAddrW'(group_index_q);
          buffer_read = stage_q != 3'd1;
          buffer_read_addr = BufferAddrW'(high_q.offset)
              + BufferAddrW'(group_first_q + group_index_q - high_q.low_row);
        end
      end
      default: ;
    endcase
  end

  // Window of the high half. A window that reads a poisoned word, or a tail outside the beam's
  // share, contributes value 0 and count 0 for every sample of the row, current item included.
  logic [WindowSamples-1:0][ValueW-1:0] window_samples;
  row_entry_t merged;
  logic window_zero;
  logic window_poison;
  logic window_region;
  logic [CountW-1:0] high_count;
  logic [1:0] window_start;

  assign window_samples = window_word_q;
  assign window_start   = start_q[1:0];

  always_comb begin
    logic [PlanRowW-1:0] distance;
    logic [PlanRowW-1:0] items_back;
    logic [3:0] window_index;
    logic [ValueW-1:0] high_value[GrainSamples];
    window_poison = position_poison_q && row_low_q != '0;
    for (int unsigned k = 0; k < GrainSamples; k++) begin
      distance = row_low_q - PlanRowW'(k);
      items_back = (distance + PlanRowW'(samples) - 1'b1) >> samples_log2;
      window_index = 4'(window_start) + 4'(k);
      high_value[k] = '0;
      if (PlanRowW'(k) < row_low_q) begin
        if ((AgeW + 1)'(items_back) <= (AgeW + 1)'(age_q)) begin
          high_value[k] = window_samples[window_index];
          if (k < 32'(samples) && window_poison_q[window_index[3:2]]) begin
            window_poison = 1'b1;
          end
        end
      end else begin
        high_value[k] = high_row_q.value[3'(PlanRowW'(k)-row_low_q)];
      end
    end

    // Take the count of the item nearest the lag
    if (item_lag_q == '0) begin
      high_count = high_row_q.count;
    end else if ((AgeW + 1)'(item_lag_q) > (AgeW + 1)'(age_q)) begin
      high_count = '0;
    end else begin
      high_count = CountW'(history_count_q);
      if (history_count_poison_q) begin
        window_poison = 1'b1;
      end
    end
    window_region = !region_ok_q && row_low_q != '0;
    window_zero   = window_poison || window_region;

    // Add the halves
    for (int unsigned k = 0; k < GrainSamples; k++) begin
      if (k < 32'(samples)) begin
        merged.value[k] = low_row_q.value[k] + (window_zero ? '0 : high_value[k]);
      end else begin
        merged.value[k] = '0;
      end
    end
    merged.count = low_row_q.count + (window_zero ? '0 : high_count);
  end

  // Output beat
  logic out_row;
  logic error_push;
  logic error_room;
  logic row_commit;
  error_event_t error_event;

  assign out_row = state_q == StRow && step_q == RowLastStep && stage_q == 3'd6;
  assign out_valid_o = state_q == StHeader || out_row;
  always_comb begin
    out_data_o = '0;
    if (state_q == StHeader) begin
      out_data_o.is_header = 1'b1;
      out_data_o.header = header_q;
      out_data_o.last = header_only_q;
    end else begin
      out_data_o.subband = PlanIndexW'(block_q);
      out_data_o.row = RowW'(dt_q);
      out_data_o.sample = result_q.value;
      out_data_o.count = result_q.count;
      out_data_o.last = block_q == blocks_q - 1'b1 && dt_q == merge_q.max_row;
    end
  end

  assign error_event = '{
          kind: result_kind_q,
          unit: UnitNear,
          beam: header_q.beam,
          grain: header_q.grain,
          detail: '0
      };
  assign error_push = result_error_q && (state_q == StRow || state_q == StHistory)
      && step_q == (state_q == StRow ? RowLastStep : HistoryLastStep) && error_room
      && (!out_row || out_ready_i);
  assign row_commit = (!out_row || out_ready_i) && (!result_error_q || error_room);

  // Error events
  nsp_fifo_sync #(
      .Width($bits(error_event_t)),
      .Depth(4)
  ) u_error_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(error_push),
      .in_ready_o(error_room),
      .in_data_i(error_event),
      .out_valid_o(error_valid_o),
      .out_ready_i(error_ready_i),
      .out_data_o(error_o),
      .level_o()
  );

  // Sequencer
  logic last_merge_of_stage;

  assign last_merge_of_stage = sub_q == stage_merges(stage_q) - 1'b1;
  assign load_done = beats_q == item_beats && plan_done;
  assign enter_load = (state_q == StHeader && out_ready_i && !header_only_q)
      || (state_q == StHistory && step_q == HistoryLastStep && (!result_error_q || error_room)
          && group_index_q + 1'b1 == groups_q && last_merge_of_stage
          && stage_q == 3'(NearStages) && block_q + 1'b1 != blocks_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      step_q <= '0;
      header_q <= '0;
      header_only_q <= 1'b0;
      level_q <= '0;
      channels_log2_q <= '0;
      plan_bank_q <= 1'b0;
      blocks_q <= '0;
      block_q <= '0;
      age_q <= '0;
      region_base_q <= '0;
      share_q <= '0;
      stage_q <= 3'd1;
      sub_q <= '0;
      dt_q <= '0;
      beats_q <= '0;
      result_error_q <= 1'b0;
      result_kind_q <= ErrUncorrectable;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (header_accept) begin
            logic [GrainW-1:0] age;
            logic [SampleAddrW-1:0] share_log2;
            header_q <= in_data_i.header;
            header_only_q <= in_data_i.last;
            level_q <= in_data_i.header.level;
            channels_log2_q <= item_config.channels_log2;
            plan_bank_q <= item_config.plan_bank;
            blocks_q <= BlockW'(1) << (item_config.channels_log2 - 4'd6);
            age = in_data_i.header.grain - in_data_i.header.prime_start;
            age_q <= (age >= GrainW'((1 << AgeW) - 1)) ? '1 : AgeW'(age);
            share_log2 = SampleAddrW'(LevelWordsLog2) - SampleAddrW'(item_config.beams_log2);
            share_q <= SampleAddrW'(1) << share_log2;
            region_base_q <= (SampleAddrW'(in_data_i.header.level) << LevelWordsLog2)
                + (SampleAddrW'(in_data_i.header.beam) << share_log2);
            block_q <= '0;
            beats_q <= '0;
            state_q <= StHeader;
          end
        end
        StHeader: begin
          if (out_ready_i) begin
            state_q <= header_only_q ? StIdle : StLoad;
          end
        end
        StLoad: begin
          if (beat_accept) begin
            beats_q <= beats_q + 1'b1;
          end
          if (load_done) begin
            stage_q <= 3'd1;
            sub_q   <= '0;
            state_q <= StSetup;
          end
        end
        StSetup: begin
          merge_q <= merge_entry;
          high_q <= high_entry;
          low_q <= low_entry;
          dt_q <= merge_entry.low_row;
          step_q <= '0;
          state_q <= StScan;
        end
        StScan: begin
          step_q <= step_q + 1'b1;
          if (step_q == 4'd1) begin
            step_q <= '0;
            if (dt_q == merge_q.low_row) begin
              group_first_q  <= split_group;
              group_high_q   <= split_group;
              group_offset_q <= '0;
            end else if (split_group != group_high_q) begin
              group_high_q   <= split_group;
              group_offset_q <= group_offset_q + ((PlanBaseW'(group_lag_q) + PlanBaseW'(3)) >> 2);
            end
            group_lag_q <= split_low;
            if (dt_q == merge_q.max_row) begin
              state_q <= StClose;
            end else begin
              dt_q <= dt_q + 1'b1;
            end
          end
        end
        StClose: begin
          groups_q <= group_high_q - group_first_q + 1'b1;
          dt_q <= merge_q.low_row;
          step_q <= '0;
          state_q <= StRow;
        end
        StRow: begin
          step_q <= step_q + 1'b1;
          if (step_q == RowLastStep) begin
            if (row_commit) begin
              step_q <= '0;
              result_error_q <= 1'b0;
              if (dt_q == merge_q.max_row) begin
                group_index_q <= '0;
                state_q <= StHistory;
              end else begin
                dt_q <= dt_q + 1'b1;
              end
            end else begin
              step_q <= step_q;
            end
          end
          if (step_q == 4'd14) begin
            result_q <= merged;
            result_error_q <= window_zero;
            result_kind_q <= window_region ? ErrRegion : ErrUncorrectable;
          end
        end
        StHistory: begin
          step_q <= step_q + 1'b1;
          if (step_q == 4'd2 && !history_used) begin
            step_q <= HistoryLastStep;
          end
          if (step_q == 4'd6 && position_poison_q) begin
            result_error_q <= 1'b1;
            result_kind_q  <= ErrUncorrectable;
          end

          // Report a poisoned word of a level-2 merge write, whose other half is lost
          if (step_q == 4'd9 && level_q == 2'd2 && sample_rvalid && sample_rpoison) begin
            result_error_q <= 1'b1;
            result_kind_q  <= ErrUncorrectable;
          end
          if (step_q == HistoryLastStep) begin
            if (!result_error_q || error_room) begin
              step_q <= '0;
              result_error_q <= 1'b0;
              if (group_index_q + 1'b1 != groups_q) begin
                group_index_q <= group_index_q + 1'b1;
              end else if (!last_merge_of_stage) begin
                sub_q   <= sub_q + 1'b1;
                state_q <= StSetup;
              end else if (stage_q != 3'(NearStages)) begin
                sub_q   <= '0;
                stage_q <= stage_q + 1'b1;
                state_q <= StSetup;
              end else if (block_q + 1'b1 != blocks_q) begin
                block_q <= block_q + 1'b1;
                beats_q <= '0;
                state_q <= StLoad;
              end else begin
                state_q <= StIdle;
              end
            end else begin
              step_q <= step_q;
            end
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Load channel samples of the block
  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      for (int unsigned lane = 0; lane < GroupChannels; lane++) begin
        logic [5:0] channel;
        channel = {in_data_i.group[0], 5'(lane)};
        channel_value_q[channel][in_data_i.sample] <= ValueW'(signed'(in_data_i.value[lane]));
        if (in_data_i.sample == '0) begin
          channel_count_q[channel] <= CountW'(in_data_i.weight[lane]);
        end else begin
          channel_count_q[channel] <= channel_count_q[channel] + CountW'(in_data_i.weight[lane]);
        end
      end
    end
  end

  // Row datapath registers
  always_ff @(posedge clk_i) begin
    if ((state_q == StScan || state_q == StRow) && step_q == 4'd0) begin
      product_q <= ProductW'(dt_q) * ProductW'(merge_q.ratio);
    end
    if (state_q == StRow) begin
      unique case (step_q)
        4'd1: begin
          row_high_q <= split_high;
          row_low_q  <= split_low;
          item_lag_q <= ((split_low << 1) + PlanRowW'(samples)) >> (3'(samples_log2) + 3'd1);
        end
        4'd2: begin
          low_row_q <= (stage_q == 3'd1) ? low_channel : source_row;
          words_q <= entry_words;
          tail_q <= SampleAddrW'(entry_tail);
          region_ok_q <= entry_region_ok;
          position_poison_q <= 1'b0;
          window_poison_q <= '0;
          history_count_poison_q <= 1'b0;
          window_word_q <= '0;
          history_count_q <= '0;
        end
        4'd3: high_row_q <= (stage_q == 3'd1) ? high_channel : source_row;
        4'd7: begin
          start_q <= (position_q >= PositionW'(row_low_q))
              ? position_q - PositionW'(row_low_q)
              : position_q + buffer_samples - PositionW'(row_low_q);
          slot_q <= (SlotW + 2)'(position_q >> slot_shift)
              - (SlotW + 2)'(item_lag_q) * (SlotW + 2)'(slot_step);
        end
        4'd8, 4'd9: begin
          if (slot_q < 0) begin
            slot_q <= slot_q + (SlotW + 2)'(slot_modulus);
          end
        end
        default: ;
      endcase
      if (sample_rvalid && step_q >= 4'd11 && step_q <= 4'd13) begin
        window_word_q[2'(step_q-4'd11)]   <= sample_rdata;
        window_poison_q[2'(step_q-4'd11)] <= sample_rpoison;
      end
      if (count_rvalid) begin
        history_count_q <= count_rdata;
        history_count_poison_q <= count_rpoison;
      end
    end
    if (state_q == StHistory) begin
      if (step_q == 4'd1) begin
        high_row_q <= (stage_q == 3'd1) ? high_channel : source_row;
        words_q <= entry_words;
        tail_q <= SampleAddrW'(entry_tail);
        region_ok_q <= entry_region_ok;
        position_poison_q <= 1'b0;
      end
    end
    if (position_rvalid) begin
      position_q <= (position_rpoison || position_rdata >= buffer_samples) ? '0 : position_rdata;
      position_poison_q <= position_rpoison;
    end
  end

  // Assertions
  `NSP_ASSERT(InputBeatAfterHeader, in_accept && state_q == StLoad |-> !in_data_i.is_header)
  `NSP_ASSERT(InputHeaderFirst, in_accept && state_q == StIdle |-> in_data_i.is_header)
  `NSP_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `NSP_ASSERT(PositionLatency, position_req && !position_write |-> ##3 position_rvalid)
  `NSP_ASSERT(SampleLatency, sample_req && !sample_write |-> ##3 sample_rvalid)
  `NSP_ASSERT(CountLatency, count_req && !count_write |-> ##3 count_rvalid)
  `NSP_ASSERT(OutputKnown, out_valid_o |-> !$isunknown(out_data_o))
  `NSP_ASSERT_KNOWN(OutputValidKnown, out_valid_o)
  `NSP_ASSERT_KNOWN(InputReadyKnown, in_ready_o)

endmodule
