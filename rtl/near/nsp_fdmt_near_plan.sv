// Near engine plan cache

`include "nsp_assert.svh"

module nsp_fdmt_near_plan
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_fdmt_near_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic                fill_i,
    input  logic [         3:0] channels_log2_i,
    input  logic [ChannelW-6:0] block_i,
    input  logic [  LevelW-1:0] level_i,
    input  logic                bank_i,
    output logic [         1:0] filled_o,
    input  logic                read_half_i,

    output plan_read_t  plan_read_o,
    input  logic        plan_ready_i,
    input  logic        plan_valid_i,
    // The depth field serves far merges only
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_entry_t plan_data_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic         [CacheIndexW-1:0] merge_index_i,
    input  logic         [CacheIndexW-1:0] high_index_i,
    input  logic         [CacheIndexW-1:0] low_index_i,
    output cache_entry_t                   merge_o,
    output cache_entry_t                   high_o,
    output cache_entry_t                   low_o
);

  localparam logic [CacheIndexW:0] LastEntry = (CacheIndexW + 1)'(CacheEntries);

  cache_entry_t cache_q[2][CacheEntries];
  logic [1:0] filled_q;
  logic fill_q;
  logic [3:0] channels_log2_q;
  logic [ChannelW-6:0] block_q;
  logic [LevelW-1:0] level_q;
  logic bank_q;
  logic fetch_q;
  logic fetch_d;
  logic [CacheIndexW:0] issue_count_q;
  logic [CacheIndexW:0] issue_count_d;
  logic plan_valid;
  logic plan_valid_q;
  logic [StageW-1:0] issue_stage_q;
  logic [SubbandW-1:0] issue_sub_q;
  logic [CacheIndexW:0] receive_count_q;
  logic [StageW-1:0] receive_stage_q;
  logic [SubbandW-1:0] receive_sub_q;
  logic [BufferAddrW-1:0] receive_end_q;

  // Form the table index of the next merge
  logic plan_issue;
  logic [PlanIndexW-1:0] index_q;
  logic [PlanIndexW-1:0] index_d;
  logic [3:0] channels_log2_d;
  logic [ChannelW-6:0] block_d;
  logic [StageW-1:0] issue_stage_d;
  logic [SubbandW-1:0] issue_sub_d;
  logic [StageW-1:0] following_stage;
  logic [SubbandW-1:0] following_sub;
  logic [PlanIndexW-1:0] following_index;
  logic [PlanIndexW-1:0] start_index;
  logic receive;

  // Compute the table index of a merge
  function automatic logic [PlanIndexW-1:0] table_index(logic [3:0] channels_log2,
                                                         logic [ChannelW-6:0] block,
                                                         logic [StageW-1:0] stage,
                                                         logic [SubbandW-1:0] subband);
    logic [PlanIndexW:0] channels;
    // The top bit only carries the channel count itself
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PlanIndexW:0] index;
    /* verilator lint_on UNUSEDSIGNAL */
    channels = (PlanIndexW + 1)'(1) << channels_log2;
    index = channels - (channels >> (stage - 3'd1))
        + ((PlanIndexW + 1)'(block) << (3'(NearStages) - stage))
        + (PlanIndexW + 1)'(subband);
    return index[PlanIndexW-1:0];
  endfunction

  // Step the issue position
  always_comb begin
    channels_log2_d = channels_log2_q;
    block_d = block_q;
    issue_stage_d = issue_stage_q;
    issue_sub_d = issue_sub_q;
    if (start_i) begin
      channels_log2_d = channels_log2_i;
      block_d = block_i;
      issue_stage_d = 3'd1;
      issue_sub_d = '0;
    end else if (plan_issue) begin
      issue_stage_d = following_stage;
      issue_sub_d   = following_sub;
    end
  end

  // Form the position after the current one from flops alone
  always_comb begin
    following_stage = issue_stage_q;
    following_sub   = issue_sub_q + 1'b1;
    if (issue_sub_q == stage_merges(issue_stage_q) - 1'b1) begin
      following_sub   = '0;
      following_stage = issue_stage_q + 1'b1;
    end
  end

  // Register the next index so that the read leaves from a flop. The shifts by the channel count
  // and the stage take most of a cycle, so the index that follows an issue is formed from flops,
  // and the late plan_ready_i only selects it.
  assign following_index = table_index(channels_log2_q, block_q, following_stage, following_sub);
  assign start_index = table_index(channels_log2_i, block_i, 3'd1, '0);

  always_comb begin
    index_d = index_q;
    if (start_i) begin
      index_d = start_index;
    end else if (plan_issue) begin
      index_d = following_index;
    end
  end

  assign plan_valid = fetch_q && issue_count_q != LastEntry;
  assign plan_issue = plan_valid && plan_ready_i;
  assign receive = plan_valid_i && fetch_q;
  assign filled_o = filled_q;

  // Count the reads issued and stop fetching after the last answer
  always_comb begin
    fetch_d = fetch_q;
    issue_count_d = issue_count_q + (CacheIndexW + 1)'(plan_issue);
    if (start_i) begin
      fetch_d = 1'b1;
      issue_count_d = '0;
    end else if (receive && receive_count_q + 1'b1 == LastEntry) begin
      fetch_d = 1'b0;
    end
  end

  // Drive the port's valid from a copy of the read valid, because the original also enables the
  // issue position, the index and the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
    end else begin
      plan_valid_q <= fetch_d && issue_count_d != LastEntry;
    end
  end

  assign plan_read_o.valid = plan_valid_q;
  assign plan_read_o.bank  = bank_q;
  assign plan_read_o.index = index_q;

  // Reduce the answer to the item's level
  cache_entry_t receive_entry;

  always_comb begin
    unique case (level_q)
      2'd1: begin
        receive_entry.low_row = plan_data_i.low_row_level1;
        receive_entry.base = plan_data_i.base_level1;
      end
      2'd2: begin
        receive_entry.low_row = plan_data_i.low_row_level2;
        receive_entry.base = plan_data_i.base_level2;
      end
      default: begin
        receive_entry.low_row = '0;
        receive_entry.base = plan_data_i.base_level0;
      end
    endcase
    receive_entry.ratio   = plan_data_i.ratio;
    receive_entry.max_row = plan_data_i.max_row;
    receive_entry.offset  = (receive_sub_q == '0) ? '0 : receive_end_q;
  end

  // Count issued and answered reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= 1'b0;
      filled_q <= '0;
      fill_q <= 1'b0;
      channels_log2_q <= '0;
      block_q <= '0;
      level_q <= '0;
      bank_q <= 1'b0;
      issue_count_q <= '0;
      issue_stage_q <= 3'd1;
      issue_sub_q <= '0;
      index_q <= '0;
      receive_count_q <= '0;
      receive_stage_q <= 3'd1;
      receive_sub_q <= '0;
      receive_end_q <= '0;
    end else if (start_i) begin
      fetch_q <= fetch_d;
      filled_q[fill_i] <= 1'b0;
      fill_q <= fill_i;
      channels_log2_q <= channels_log2_d;
      block_q <= block_d;
      level_q <= level_i;
      bank_q <= bank_i;
      issue_count_q <= issue_count_d;
      issue_stage_q <= issue_stage_d;
      issue_sub_q <= issue_sub_d;
      index_q <= index_d;
      receive_count_q <= '0;
      receive_stage_q <= 3'd1;
      receive_sub_q <= '0;
    end else begin
      fetch_q <= fetch_d;
      issue_count_q <= issue_count_d;
      if (plan_issue) begin
        issue_stage_q <= issue_stage_d;
        issue_sub_q <= issue_sub_d;
        index_q <= index_d;
      end
      if (receive) begin
        receive_count_q <= receive_count_q + 1'b1;
        receive_end_q <= receive_entry.offset
            + BufferAddrW'(receive_entry.max_row - receive_entry.low_row + 1'b1);
        if (receive_sub_q == stage_merges(receive_stage_q) - 1'b1) begin
          receive_sub_q   <= '0;
          receive_stage_q <= receive_stage_q + 1'b1;
        end else begin
          receive_sub_q <= receive_sub_q + 1'b1;
        end
        if (receive_count_q + 1'b1 == LastEntry) begin
          filled_q[fill_q] <= 1'b1;
        end
      end
    end
  end

  // Store entries in table order
  always_ff @(posedge clk_i) begin
    if (receive) begin
      cache_q[fill_q][receive_count_q[CacheIndexW-1:0]] <= receive_entry;
    end
  end

  assign merge_o = cache_q[read_half_i][merge_index_i];
  assign high_o  = cache_q[read_half_i][high_index_i];
  assign low_o   = cache_q[read_half_i][low_index_i];

  `NSP_ASSERT(PlanAnswerExpected, plan_valid_i |-> fetch_q)
  `NSP_ASSERT(StartWhenIdle, start_i |-> !fetch_q)
  `NSP_ASSERT(PlanHeld, plan_read_o.valid && !plan_ready_i |=> plan_read_o.valid && $stable
                        (plan_read_o.index))
  `NSP_ASSERT(IndexFollowsPosition, fetch_q |-> index_q == table_index(
                                    channels_log2_q, block_q, issue_stage_q, issue_sub_q))
  `NSP_ASSERT(AnswersFollowReads, receive |-> receive_count_q < issue_count_q)
  `NSP_ASSERT(PlanValidMatchesReads, plan_read_o.valid == plan_valid)

endmodule
