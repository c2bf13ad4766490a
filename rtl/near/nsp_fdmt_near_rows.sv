// Near engine row generator

`include "nsp_assert.svh"

module nsp_fdmt_near_rows
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_fdmt_near_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               item_valid_i,
    output logic               item_ready_o,
    input  item_header_t       item_header_i,
    input  logic               item_header_only_i,
    input  logic         [3:0] item_channels_log2_i,
    input  logic               item_plan_bank_i,
    input  logic         [3:0] item_beams_log2_i,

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
    logic [PlanRowW-1:0] high_index;
  } split_row_t;

  localparam int unsigned QueueDepth = 12;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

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

  // Pipeline registers, two rows a cycle
  logic [PairRows-1:0] product_valid_q;
  seq_row_t [PairRows-1:0] product_row_q;
  logic [PairRows-1:0][ProductW-1:0] product_q;
  logic [PairRows-1:0] split_valid_q;
  split_row_t [PairRows-1:0] split_q;

  // Row queue ahead of the token former
  split_row_t queue_q[QueueDepth];
  logic [QueueCountW-1:0] queue_count_q;

  logic out_valid_q;
  row_token_t out_q;

  // Item fields of the tokens being formed
  item_header_t token_header_q;
  logic [AgeW-1:0] token_age_q;
  logic [3:0] token_beams_log2_q;

  // Running visit state
  logic [PlanRowW-1:0] last_high_index_q;
  logic [PlanBaseW-1:0] base_q;
  logic [PlanBaseW-1:0] slot_q;

  logic out_free;
  assign out_free = !out_valid_q || out_ready_i;
  assign out_valid_o = out_valid_q;
  assign out_token_o = out_q;

  // Plan cache of the block
  logic plan_start;
  logic item_accept;
  logic [1:0] plan_filled;
  logic [BlockW-1:0] fetch_block;
  logic [StageW-1:0] next_stage;
  logic [SubbandW-1:0] next_sub;
  logic [CacheIndexW-1:0] high_index;
  logic [CacheIndexW-1:0] low_index;
  cache_entry_t merge_entry;
  cache_entry_t high_entry;
  cache_entry_t low_entry;

  assign high_index = (next_stage == 3'd1) ? '0 : cache_index(
      next_stage - 3'd1, {next_sub[4:0], 1'b0}
  );
  assign low_index = (next_stage == 3'd1) ? '0 : cache_index(
      next_stage - 3'd1, {next_sub[4:0], 1'b1}
  );

  nsp_fdmt_near_plan u_plan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(plan_start),
      .fill_i(fetch_block[0]),
      .channels_log2_i(item_accept ? item_channels_log2_i : channels_log2_q),
      .block_i(fetch_block[ChannelW-6:0]),
      .level_i(item_accept ? item_header_i.level : header_q.level),
      .bank_i(item_accept ? item_plan_bank_i : plan_bank_q),
      .filled_o(plan_filled),
      .read_half_i(block_q[0]),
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

  // Reserve queue room for the rows in the split pipeline
  logic [QueueCountW:0] queue_pending;
  logic step;

  always_comb begin
    queue_pending = (QueueCountW + 1)'(queue_count_q);
    for (int unsigned row = 0; row < PairRows; row++) begin
      queue_pending = queue_pending + (QueueCountW + 1)'(product_valid_q[row])
          + (QueueCountW + 1)'(split_valid_q[row]);
    end
  end

  assign step = queue_pending + (QueueCountW + 1)'(PairRows) <= (QueueCountW + 1)'(QueueDepth);

  // Choose the merge that follows the current rows
  logic second_row;
  logic merge_ends;
  logic merge_last_of_stage;
  logic seq_valid;
  logic seq_block_last;

  assign second_row = dt_q != merge_q.max_row;
  assign merge_ends = !second_row || dt_q + 1'b1 == merge_q.max_row;
  assign merge_last_of_stage = sub_q == stage_merges(stage_q) - 1'b1;
  assign seq_valid = state_q == GenRows && merge_started_q;
  assign seq_block_last = seq_valid && merge_ends && merge_last_of_stage
      && stage_q == 3'(NearStages);

  always_comb begin
    next_stage = 3'd1;
    next_sub   = '0;
    if (merge_started_q) begin
      if (!merge_last_of_stage) begin
        next_stage = stage_q;
        next_sub   = sub_q + 1'b1;
      end else if (stage_q != 3'(NearStages)) begin
        next_stage = stage_q + 1'b1;
      end
    end
  end

  // Item, block and merge sequencing. The next item's first plan fetch starts while the rows of
  // the item before it drain, and its header waits until they have left.
  logic block_ready;
  logic [GrainW-1:0] item_age;
  logic item_before;
  logic pipeline_empty;
  logic header_step;

  assign pipeline_empty = product_valid_q == '0 && split_valid_q == '0 && queue_count_q == '0;
  assign block_ready = plan_filled[block_q[0]] && half_full_i[half_q];
  assign item_ready_o = state_q == GenIdle;
  assign item_accept = item_valid_i && item_ready_o;
  assign header_step = state_q == GenHeader && out_free && pipeline_empty;
  assign fetch_block = (state_q == GenIdle) ? '0 : block_q + 1'b1;
  assign plan_start = (item_accept && !item_header_only_i)
      || (state_q == GenFetch && block_ready && block_q + 1'b1 != blocks_q);

  // Age an item by its grains since the prime start. Grains wrap at 2^32, so a difference of 2^31
  // or more puts the item before the prime start, where it reads no history.
  assign item_age = item_header_i.grain - item_header_i.prime_start;
  assign item_before = item_age[GrainW-1];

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
          if (item_accept) begin
            header_q <= item_header_i;
            header_only_q <= item_header_only_i;
            if (item_before) begin
              age_q <= '0;
            end else if (item_age >= GrainW'((1 << AgeW) - 1)) begin
              age_q <= '1;
            end else begin
              age_q <= AgeW'(item_age);
            end
            channels_log2_q <= item_channels_log2_i;
            plan_bank_q <= item_plan_bank_i;
            beams_log2_q <= item_beams_log2_i;
            blocks_q <= BlockW'(1) << (item_channels_log2_i - 4'd6);
            block_q <= '0;
            state_q <= GenHeader;
          end
        end
        GenHeader: begin
          if (header_step) begin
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
            if (!merge_started_q || merge_ends) begin
              merge_started_q <= 1'b1;
              stage_q <= next_stage;
              sub_q <= next_sub;
              merge_q <= merge_entry;
              high_q <= high_entry;
              low_q <= low_entry;
              dt_q <= merge_entry.low_row;
            end else begin
              dt_q <= dt_q + PlanRowW'(PairRows);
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

  // Multiply both rows by the merge ratio
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= '0;
      split_valid_q   <= '0;
    end else begin
      product_valid_q[0] <= seq_valid && step;
      product_valid_q[1] <= seq_valid && step && second_row;
      split_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < PairRows; row++) begin
      logic [PlanRowW-1:0] dt;
      logic last;
      dt   = dt_q + PlanRowW'(row);
      last = (row == 0) ? !second_row : 1'b1;
      product_q[row] <= ProductW'(dt) * ProductW'(merge_q.ratio);
      product_row_q[row].stage <= stage_q;
      product_row_q[row].sub <= sub_q;
      product_row_q[row].dt <= dt;
      product_row_q[row].merge_first <= row == 0 && dt_q == merge_q.low_row;
      product_row_q[row].merge_last <= dt == merge_q.max_row;
      product_row_q[row].item_last <= seq_block_last && block_q + 1'b1 == blocks_q && last;
      product_row_q[row].channel_release <= stage_q == 3'd1 && merge_ends && merge_last_of_stage
          && last;
      product_row_q[row].block <= block_q;
      product_row_q[row].half <= half_q;
      product_row_q[row].merge <= merge_q;
      product_row_q[row].high <= high_q;
      product_row_q[row].low <= low_q;
    end
  end

  // Round each product into the two halves' rows. Stage 1 reads one channel for every row of a
  // merge, so the whole merge is one visit there.
  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < PairRows; row++) begin
      logic [ProductW-1:0] rounded;
      logic [PlanRowW-1:0] dt_high;
      rounded = product_q[row] + ProductW'(1 << (RatioW - 1));
      dt_high = PlanRowW'(rounded >> RatioW);
      split_q[row].seq <= product_row_q[row];
      split_q[row].dt_high <= dt_high;
      split_q[row].dt_low <= product_row_q[row].dt - dt_high;
      split_q[row].high_index <= (product_row_q[row].stage == 3'd1) ? '0 : dt_high;
    end
  end

  // Pair two rows of one visit that read the same high-half row into a token. At stage 1 a visit
  // spans rows that read different rows of the channel's one tail, which never pair. A row whose
  // visit may continue waits for the row behind it, which always follows within the merge.
  split_row_t head;
  split_row_t second;
  // Only the third row's high-half index is read
  /* verilator lint_off UNUSEDSIGNAL */
  split_row_t third;
  /* verilator lint_on UNUSEDSIGNAL */
  logic form_single;
  logic form_pair;
  logic token_visit_last;
  logic [1:0] pops;

  assign head   = queue_q[0];
  assign second = queue_q[1];
  assign third  = queue_q[2];

  always_comb begin
    form_single = 1'b0;
    form_pair = 1'b0;
    token_visit_last = 1'b0;
    if (queue_count_q != '0 && out_free) begin
      if (head.seq.merge_last) begin
        form_single = 1'b1;
        token_visit_last = 1'b1;
      end else if (queue_count_q >= 2 && second.high_index != head.high_index) begin
        form_single = 1'b1;
        token_visit_last = 1'b1;
      end else if (queue_count_q >= 2 && second.dt_high != head.dt_high) begin
        form_single = 1'b1;
      end else if (queue_count_q >= 2 && second.seq.merge_last) begin
        form_pair = 1'b1;
        token_visit_last = 1'b1;
      end else if (queue_count_q >= 3) begin
        form_pair = 1'b1;
        token_visit_last = third.high_index != head.high_index;
      end
    end
  end

  assign pops = form_pair ? 2'd2 : (form_single ? 2'd1 : 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q - QueueCountW'(pops)
          + QueueCountW'(split_valid_q[0]) + QueueCountW'(split_valid_q[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      logic [QueueCountW:0] source;
      logic [QueueCountW:0] fill;
      source = (QueueCountW + 1)'(entry) + (QueueCountW + 1)'(pops);
      fill = (QueueCountW + 1)'(entry) + (QueueCountW + 1)'(pops)
          - (QueueCountW + 1)'(queue_count_q);
      if (source < (QueueCountW + 1)'(queue_count_q)) begin
        queue_q[entry] <= queue_q[source[QueueCountW-1:0]];
      end else if (fill == '0 && split_valid_q[0]) begin
        queue_q[entry] <= split_q[0];
      end else if (fill == 1 && split_valid_q[1]) begin
        queue_q[entry] <= split_q[1];
      end
    end
  end

  // Form the token
  logic token_visit_first;
  logic [PlanRowW-1:0] token_last_low;
  logic [TailWordsW-1:0] token_words;
  logic [PlanBaseW-1:0] token_base;
  // Only the last row's lag and item flags are read
  /* verilator lint_off UNUSEDSIGNAL */
  split_row_t token_end;
  /* verilator lint_on UNUSEDSIGNAL */

  assign token_end = form_pair ? second : head;
  assign token_visit_first = head.seq.merge_first || head.high_index != last_high_index_q;
  assign token_last_low = token_end.dt_low;
  assign token_words = TailWordsW'((token_last_low + PlanRowW'(3)) >> 2);
  assign token_base = head.seq.merge_first ? head.seq.merge.base : base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      token_header_q <= '0;
      token_age_q <= '0;
      token_beams_log2_q <= '0;
      last_high_index_q <= '0;
      base_q <= '0;
      slot_q <= '0;
    end else if (out_free) begin
      out_valid_q <= 1'b0;
      if (header_step) begin
        out_valid_q <= 1'b1;
        token_header_q <= header_q;
        token_age_q <= age_q;
        token_beams_log2_q <= beams_log2_q;
        out_q <= '0;
        out_q.is_header <= 1'b1;
        out_q.header_only <= header_only_q;
        out_q.header <= header_q;
        out_q.age <= age_q;
        out_q.beams_log2 <= beams_log2_q;
        slot_q <= '0;
      end else if (form_single || form_pair) begin
        out_valid_q <= 1'b1;
        out_q.is_header <= 1'b0;
        out_q.header_only <= 1'b0;
        out_q.header <= token_header_q;
        out_q.age <= token_age_q;
        out_q.beams_log2 <= token_beams_log2_q;
        out_q.stage <= head.seq.stage;
        out_q.block <= head.seq.block;
        out_q.item_last <= token_end.seq.item_last;
        out_q.channel_release <= token_end.seq.channel_release;
        out_q.dt <= head.seq.dt;
        out_q.dt_low <= head.dt_low;
        out_q.pair <= form_pair;
        out_q.visit_first <= token_visit_first;
        out_q.visit_last <= token_visit_last;
        out_q.base <= token_base;
        out_q.words_new <= token_words;
        out_q.slot <= slot_q;
        out_q.channel_half <= head.seq.half;
        if (head.seq.stage == 3'd1) begin
          out_q.high_addr <= BufferAddrW'({head.seq.sub, 1'b0});
          out_q.low_addr  <= BufferAddrW'({head.seq.sub, 1'b1});
        end else begin
          out_q.high_addr <= head.seq.high.offset
              + BufferAddrW'(head.dt_high - head.seq.high.low_row);
          out_q.low_addr <= head.seq.low.offset + BufferAddrW'(head.dt_low - head.seq.low.low_row);
        end
        out_q.write_addr <= head.seq.merge.offset
            + BufferAddrW'(head.seq.dt - head.seq.merge.low_row);
        last_high_index_q <= head.high_index;
        base_q <= token_base;
        if (token_visit_last) begin
          base_q <= token_base + PlanBaseW'(token_words);
          slot_q <= slot_q + 1'b1;
        end
      end
    end
  end

  `NSP_ASSERT(HeaderAfterRows, header_step |-> !form_single && !form_pair)
  `NSP_ASSERT(QueueNeverOverflows, 32'(queue_count_q) <= QueueDepth)
  `NSP_ASSERT(PairInOneVisit,
              form_pair |-> second.dt_high == head.dt_high && second.dt_low == head.dt_low + 1'b1)
  `NSP_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_token_o))
  `NSP_ASSERT_KNOWN(OutputValidKnown, out_valid_o)
  `NSP_ASSERT(BeforePrimeStartHasNoAge, item_accept && item_before |=> age_q == '0)

endmodule
