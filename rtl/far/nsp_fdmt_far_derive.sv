// Far plan entry derivation

`include "nsp_assert.svh"

module nsp_fdmt_far_derive
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          run_i,
    input  logic        [     LevelW-1:0] level_i,
    input  logic        [     ChannelW:0] channels_i,
    input  logic        [     StageW-1:0] stage_i,
    input  logic        [   SubbandW-1:0] subband_i,
    // Plan entries
    output logic                          request_o,
    output logic        [ PlanIndexW-1:0] index_o,
    input  logic                          grant_i,
    input  logic                          plan_ready_i,
    input  plan_entry_t                   plan_data_i,
    // Entry fields and derived rows
    output logic                          done_o,
    output logic        [     RatioW-1:0] ratio_o,
    output logic        [  BeatAddrW-1:0] base_o,
    output logic        [DepthShiftW-1:0] depth_shift_o,
    output logic        [       RowW-1:0] low_row_o,
    output logic        [       RowW-1:0] max_row_o,
    output logic        [       RowW-1:0] high_low_o,
    output logic        [       RowW-1:0] high_max_o
);

  typedef enum logic [2:0] {
    DeriveIndex,
    DeriveRead,
    DeriveWait,
    DeriveMultiply,
    DeriveRound,
    DeriveDone
  } derive_e;

  derive_e derive_q;
  logic [1:0] wait_q;

  logic [RatioW-1:0] entry_ratio_q;
  logic [NumLevels-1:0][PlanBaseW-1:0] entry_bases_q;
  logic [DepthShiftW-1:0] entry_depth_q;
  logic [RowW-1:0] derive_low_q;
  logic [RowW-1:0] derive_max_q;
  logic [ProductW-1:0] low_product_q;
  logic [ProductW-1:0] max_product_q;
  logic [RowW-1:0] high_low_q;
  logic [RowW-1:0] high_max_q;
  logic [BeatAddrW-1:0] entry_base;
  logic [DepthShiftW-1:0] entry_depth_shift;

  // Offer the entry index to the plan request register, which takes it in the same cycle
  assign request_o = run_i && derive_q == DeriveIndex;
  assign index_o = PlanIndexW'(channels_i - (channels_i >> (stage_i - 1'b1))
      + (ChannelW + 1)'(subband_i));

  logic [1:0] unused_reserved;

  assign unused_reserved = plan_data_i.reserved;

  always_comb begin
    unique case (level_i)
      2'd1: entry_base = BeatAddrW'(entry_bases_q[1]);
      2'd2: entry_base = BeatAddrW'(entry_bases_q[2]);
      default: entry_base = BeatAddrW'(entry_bases_q[0]);
    endcase
  end
  // Count the buffer's depth in beats, of which a level-2 beat holds two items
  logic paired;

  assign paired = beat_items(level_i) == 2'd2;
  assign entry_depth_shift = entry_depth_q + DepthShiftW'(level_i) - DepthShiftW'(paired);

  // Step through the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_q <= DeriveIndex;
      wait_q   <= '0;
    end else if (run_i) begin
      unique case (derive_q)
        DeriveIndex: begin
          if (grant_i) begin
            derive_q <= DeriveRead;
          end
        end
        DeriveRead: begin
          if (plan_ready_i) begin
            derive_q <= DeriveWait;
            wait_q   <= '0;
          end
        end
        DeriveWait: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 2'(TableReadLatency - 1)) begin
            derive_q <= DeriveMultiply;
          end
        end
        DeriveMultiply: derive_q <= DeriveRound;
        DeriveRound: derive_q <= DeriveDone;
        default: derive_q <= DeriveIndex;
      endcase
    end
  end

  // Take the entry and derive its rows
  always_ff @(posedge clk_i) begin
    if (run_i) begin
      if (derive_q == DeriveWait && wait_q == 2'(TableReadLatency - 1)) begin
        entry_ratio_q <= plan_data_i.ratio;
        entry_bases_q <= {
          plan_data_i.base_level2, plan_data_i.base_level1, plan_data_i.base_level0
        };
        entry_depth_q <= plan_data_i.depth_log2;
        derive_max_q <= RowW'(plan_data_i.max_row);
        unique case (level_i)
          2'd1: derive_low_q <= RowW'(plan_data_i.low_row_level1);
          2'd2: derive_low_q <= RowW'(plan_data_i.low_row_level2);
          default: derive_low_q <= '0;
        endcase
      end
      if (derive_q == DeriveMultiply) begin
        low_product_q <= ProductW'(derive_low_q) * ProductW'(entry_ratio_q) + ProductW'(1 << 15);
        max_product_q <= ProductW'(derive_max_q) * ProductW'(entry_ratio_q) + ProductW'(1 << 15);
      end
      if (derive_q == DeriveRound) begin
        high_low_q <= RowW'(low_product_q >> RatioW);
        high_max_q <= RowW'(max_product_q >> RatioW);
      end
    end
  end

  assign done_o = derive_q == DeriveDone;
  assign ratio_o = entry_ratio_q;
  assign base_o = entry_base;
  assign depth_shift_o = entry_depth_shift;
  assign low_row_o = derive_low_q;
  assign max_row_o = derive_max_q;
  assign high_low_o = high_low_q;
  assign high_max_o = high_max_q;

  `NSP_ASSERT(DeriveOnlyWhenRun, derive_q != DeriveIndex |-> run_i)
  `NSP_ASSERT(GrantOnlyOnRequest, grant_i |-> request_o)
  `NSP_ASSERT(ReadyOnlyWhenReading, plan_ready_i |-> derive_q == DeriveRead)

endmodule
