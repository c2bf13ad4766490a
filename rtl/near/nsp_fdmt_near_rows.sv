// Near engine row generator

`include "nsp_assert.svh"

module nsp_fdmt_near_rows
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_fdmt_near_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         item_valid_i,
    output logic         item_ready_o,
    input  item_header_t item_header_i,
    input  logic         item_header_only_i,
    input  logic [  3:0] item_channels_log2_i,
    input  logic         item_plan_bank_i,
    input  logic [  3:0] item_beams_log2_i,

    input logic [1:0] half_full_i,

    output plan_read_t  plan_read_o,
    input  logic        plan_ready_i,
    input  logic        plan_valid_i,
    input  plan_entry_t plan_data_i,

    output logic       out_valid_o,
    input  logic       out_ready_i,
    output row_token_t out_token_o
);

  localparam int unsigned ProductW = PlanRowW + RatioW;

  typedef enum logic [1:0] {
    GenIdle,
    GenHeader,
    GenFetch,
    GenRows
  } gen_state_e;

  // Row of the sequencer and of the split stages
  typedef struct packed {
    logic [StageW-1:0]   stage;
    logic [SubbandW-1:0] sub;
    logic [PlanRowW-1:0] dt;
    logic                merge_first;
    logic                merge_last;
    logic                block_last;
    logic                item_last;
    logic                channel_release;
    logic [BlockW-1:0]   block;
    logic                half;
    cache_entry_t        merge;
    cache_entry_t        high;
    cache_entry_t        low;
  } seq_row_t;

  typedef struct packed {
    seq_row_t            seq;
    logic [PlanRowW-1:0] dt_high;
    logic [PlanRowW-1:0] dt_low;
  } split_row_t;

  // Item state
  gen_state_e state_q;
  item_header_t header_q;
  logic header_only_q;
  logic [AgeW-1:0] age_q;
  logic [3:0] channels_log2_q;
  logic plan_bank_q;
  logic [3:0] beams_log2_q;
  logic [BlockW-1:0] blocks_q;
  logic [BlockW-1:0] block_q;
  logic half_q;

  // Sequencer position
  logic [StageW-1:0] stage_q;
  logic [SubbandW-1:0] sub_q;
  logic [PlanRowW-1:0] dt_q;
  logic merge_started_q;
  cache_entry_t merge_q;
  cache_entry_t high_q;
  cache_entry_t low_q;

  // Pipeline registers
  logic product_valid_q;
  seq_row_t product_row_q;
  logic [ProductW-1:0] product_q;
  logic split_valid_q;
  split_row_t split_q;
  logic held_valid_q;
  split_row_t held_q;
  logic [PlanRowW-1:0] held_high_index_q;
  logic out_valid_q;
  row_token_t out_q;

  // Running visit state
  logic [PlanRowW-1:0] last_high_index_q;
  logic [PlanBaseW-1:0] base_q;
  logic [PlanBaseW-1:0] slot_q;

  // Advance the whole generator when the output register can move
  logic step;
  assign step = !out_valid_q || out_ready_i;
  assign out_valid_o = out_valid_q;
  assign out_token_o = out_q;

  // Plan cache of the block
  logic plan_start;
  logic plan_done;
  logic [StageW-1:0] next_stage;
  logic [SubbandW-1:0] next_sub;
  logic [CacheIndexW-1:0] high_index;
  logic [CacheIndexW-1:0] low_index;
  cache_entry_t merge_entry;
  cache_entry_t high_entry;
  cache_entry_t low_entry;

  assign high_index = (next_stage == 3'd1) ? '0 : cache_index(next_stage - 3'd1, {next_sub[4:0], 1'b0});
  assign low_index = (next_stage == 3'd1) ? '0 : cache_index(next_stage - 3'd1, {next_sub[4:0], 1'b1});

  nsp_fdmt_near_plan u_plan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(plan_start),
      .channels_log2_i(channels_log2_q),
      .block_i(block_q[ChannelW-6:0]),
      .level_i(header_q.level),
      .bank_i(plan_bank_q),
      .done_o(plan_done),
      .plan_read_o(plan_read_o),
      .plan_ready_i(plan_ready_i),
      .plan_valid_i(plan_valid_i),
      .plan_data_i(plan_data_i),
      .merge_index_i(cache_index(next_stage, next_sub)),
      .high_index_i(high_index),
      .low_index_i(low_index),
      .merge_o(merge_entry),
      .high_o(high_entry),
      .low_o(low_entry)
  );

  // Choose the merge that follows the current row
  logic row_last_of_merge;
  logic merge_last_of_stage;
  logic seq_valid;
  logic seq_block_last;

  assign row_last_of_merge = dt_q == merge_q.max_row;
  assign merge_last_of_stage = sub_q == stage_merges(stage_q) - 1'b1;
  assign seq_valid = state_q == GenRows && merge_started_q;
  assign seq_block_last = seq_valid && row_last_of_merge && merge_last_of_stage
      && stage_q == 3'(NearStages);

  always_comb begin
    next_stage = 3'd1;
    next_sub = '0;
    if (merge_started_q) begin
      if (!merge_last_of_stage) begin
        next_stage = stage_q;
        next_sub = sub_q + 1'b1;
      end else if (stage_q != 3'(NearStages)) begin
        next_stage = stage_q + 1'b1;
      end
    end
  end

  // Item, block and merge sequencing
  logic block_ready;
  logic [GrainW-1:0] item_age;

  assign block_ready = plan_done && half_full_i[half_q];
  assign item_ready_o = state_q == GenIdle && !product_valid_q && !split_valid_q && !held_valid_q;
  assign plan_start = (state_q == GenHeader && step && !header_only_q)
      || (seq_block_last && step && block_q + 1'b1 != blocks_q);
  assign item_age = item_header_i.grain - item_header_i.prime_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GenIdle;
      header_q <= '0;
      header_only_q <= 1'b0;
      age_q <= '0;
      channels_log2_q <= '0;
      plan_bank_q <= 1'b0;
      beams_log2_q <= '0;
      blocks_q <= '0;
      block_q <= '0;
      half_q <= 1'b0;
      stage_q <= 3'd1;
      sub_q <= '0;
      dt_q <= '0;
      merge_started_q <= 1'b0;
      merge_q <= '0;
      high_q <= '0;
      low_q <= '0;
    end else begin
      unique case (state_q)
        GenIdle: begin
          if (item_valid_i && item_ready_o) begin
            header_q <= item_header_i;
            header_only_q <= item_header_only_i;
            age_q <= (item_age >= GrainW'((1 << AgeW) - 1)) ? '1 : AgeW'(item_age);
            channels_log2_q <= item_channels_log2_i;
            plan_bank_q <= item_plan_bank_i;
            beams_log2_q <= item_beams_log2_i;
            blocks_q <= BlockW'(1) << (item_channels_log2_i - 4'd6);
            block_q <= '0;
            state_q <= GenHeader;
          end
        end
        GenHeader: begin
          if (step) begin
            state_q <= header_only_q ? GenIdle : GenFetch;
          end
        end
        GenFetch: begin
          merge_started_q <= 1'b0;
          if (block_ready) begin
            state_q <= GenRows;
          end
        end
        GenRows: begin
          if (step) begin
            if (!merge_started_q || row_last_of_merge) begin
              merge_started_q <= 1'b1;
              stage_q <= next_stage;
              sub_q <= next_sub;
              merge_q <= merge_entry;
              high_q <= high_entry;
              low_q <= low_entry;
              dt_q <= merge_entry.low_row;
            end else begin
              dt_q <= dt_q + 1'b1;
            end
            if (seq_block_last) begin
              merge_started_q <= 1'b0;
              half_q <= !half_q;
              if (block_q + 1'b1 != blocks_q) begin
                block_q <= block_q + 1'b1;
                state_q <= GenFetch;
              end else begin
                state_q <= GenIdle;
              end
            end
          end
        end
        default: state_q <= GenIdle;
      endcase
    end
  end

  // Multiply the row by the merge ratio
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      split_valid_q <= 1'b0;
    end else if (step) begin
      product_valid_q <= seq_valid;
      split_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      product_q <= ProductW'(dt_q) * ProductW'(merge_q.ratio);
      product_row_q.stage <= stage_q;
      product_row_q.sub <= sub_q;
      product_row_q.dt <= dt_q;
      product_row_q.merge_first <= dt_q == merge_q.low_row;
      product_row_q.merge_last <= row_last_of_merge;
      product_row_q.block_last <= seq_block_last;
      product_row_q.item_last <= seq_block_last && block_q + 1'b1 == blocks_q;
      product_row_q.channel_release <= stage_q == 3'd1 && row_last_of_merge && merge_last_of_stage;
      product_row_q.block <= block_q;
      product_row_q.half <= half_q;
      product_row_q.merge <= merge_q;
      product_row_q.high <= high_q;
      product_row_q.low <= low_q;
    end
  end

  // Round the product into the two halves' rows
  logic [ProductW-1:0] product_rounded;
  logic [PlanRowW-1:0] split_high;

  assign product_rounded = product_q + ProductW'(1 << (RatioW - 1));
  assign split_high = PlanRowW'(product_rounded >> RatioW);

  always_ff @(posedge clk_i) begin
    if (step) begin
      split_q.seq <= product_row_q;
      split_q.dt_high <= split_high;
      split_q.dt_low <= product_row_q.dt - split_high;
    end
  end

  // Hold each row until the next one shows whether its visit ends. Stage 1 reads one channel for
  // every row of a merge, so the whole merge is one visit there.
  logic [PlanRowW-1:0] split_high_index;
  logic release_held;
  logic held_visit_last;

  assign split_high_index = (split_q.seq.stage == 3'd1) ? '0 : split_q.dt_high;
  assign held_visit_last = held_q.seq.merge_last
      || (split_valid_q && split_high_index != held_high_index_q);
  assign release_held = held_valid_q && (held_q.seq.merge_last || split_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_q <= '0;
      held_high_index_q <= '0;
    end else if (step) begin
      if (split_valid_q) begin
        held_valid_q <= 1'b1;
        held_q <= split_q;
        held_high_index_q <= split_high_index;
      end else if (release_held) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  // Form the token of a released row
  logic held_visit_first;
  logic [TailWordsW-1:0] held_words;
  logic [PlanBaseW-1:0] held_base;

  assign held_visit_first = held_q.seq.merge_first || held_high_index_q != last_high_index_q;
  assign held_words = TailWordsW'((held_q.dt_low + PlanRowW'(3)) >> 2);
  assign held_base = held_q.seq.merge_first ? held_q.seq.merge.base : base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      last_high_index_q <= '0;
      base_q <= '0;
      slot_q <= '0;
    end else if (step) begin
      out_valid_q <= 1'b0;
      if (state_q == GenHeader) begin
        out_valid_q <= 1'b1;
        out_q <= '0;
        out_q.is_header <= 1'b1;
        out_q.header_only <= header_only_q;
        out_q.header <= header_q;
        out_q.age <= age_q;
        out_q.beams_log2 <= beams_log2_q;
        slot_q <= '0;
      end else if (release_held) begin
        out_valid_q <= 1'b1;
        out_q.is_header <= 1'b0;
        out_q.header_only <= 1'b0;
        out_q.header <= header_q;
        out_q.age <= age_q;
        out_q.beams_log2 <= beams_log2_q;
        out_q.stage <= held_q.seq.stage;
        out_q.block <= held_q.seq.block;
        out_q.item_last <= held_q.seq.item_last;
        out_q.channel_release <= held_q.seq.channel_release;
        out_q.dt <= held_q.seq.dt;
        out_q.dt_low <= held_q.dt_low;
        out_q.visit_first <= held_visit_first;
        out_q.visit_last <= held_visit_last;
        out_q.base <= held_base;
        out_q.words_new <= held_words;
        out_q.slot <= slot_q;
        out_q.channel_half <= held_q.seq.half;
        if (held_q.seq.stage == 3'd1) begin
          out_q.high_addr <= BufferAddrW'({held_q.seq.sub, 1'b0});
          out_q.low_addr  <= BufferAddrW'({held_q.seq.sub, 1'b1});
        end else begin
          out_q.high_addr <= held_q.seq.high.offset
              + BufferAddrW'(held_q.dt_high - held_q.seq.high.low_row);
          out_q.low_addr <= held_q.seq.low.offset
              + BufferAddrW'(held_q.dt_low - held_q.seq.low.low_row);
        end
        out_q.write_addr <= held_q.seq.merge.offset
            + BufferAddrW'(held_q.seq.dt - held_q.seq.merge.low_row);
        last_high_index_q <= held_high_index_q;
        base_q <= held_base;
        if (held_visit_last) begin
          base_q <= held_base + PlanBaseW'(held_words);
          slot_q <= slot_q + 1'b1;
        end
      end
    end
  end

  `NSP_ASSERT(HeldRowFollowed, held_valid_q && !held_q.seq.merge_last |-> split_valid_q
              || product_valid_q || seq_valid)
  `NSP_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_token_o))
  `NSP_ASSERT_KNOWN(OutputValidKnown, out_valid_o)

endmodule
