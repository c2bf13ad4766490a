// Far history beat packer

`include "nsp_assert.svh"

module nsp_fdmt_far_history
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  history_target_t target_i,
    input  logic            row_valid_i,
    output logic            row_ready_o,
    input  row_word_t       row_i,
    input  logic            row_last_i,
    output logic            write_valid_o,
    input  logic            write_ready_i,
    output history_write_t  write_o,
    output logic            idle_o
);

  logic [BeatDataW-1:0] sample_beat_q;
  logic [BeatDataW-1:0] sample_beat_d;
  logic [3:0] position_q;
  logic [HistoryGroupW-1:0] group_q;
  logic [3:0] rows_per_beat;
  logic [1:0] sample_shift;
  logic [1:0] sample_swap;
  logic [8:0] count_base;
  logic paired;
  logic [BeatAddrW-1:0] beat_index;
  logic [BeatAddrW-1:0] slot;
  logic [CountW-1:0] previous_count;
  logic beat_full;
  logic take;

  // Derive the level geometry
  always_comb begin
    unique case (target_i.level)
      2'd1: begin
        rows_per_beat = 4'd5;
        sample_shift  = 2'd2;
        count_base    = 9'd320;
      end
      2'd2: begin
        rows_per_beat = 4'd4;
        sample_shift  = 2'd2;
        count_base    = 9'd256;
      end
      default: begin
        rows_per_beat = 4'd3;
        sample_shift  = 2'd3;
        count_base    = 9'd384;
      end
    endcase
  end

  // Write a level-2 pair at its odd item, into the slot of the pair
  assign paired = beat_items(target_i.level) == 2'd2;
  assign beat_index = paired ? BeatAddrW'(target_i.grain >> 1) : BeatAddrW'(target_i.grain);
  assign slot = beat_index & ((BeatAddrW'(1) << target_i.depth_shift) - 1'b1);
  assign previous_count = row_previous(row_i.sample).count;

  // Put the previous item's samples first in a pair, where the row word holds them above its own
  assign sample_swap = paired ? 2'd2 : 2'd0;

  // Place the row's samples and counts in the beat
  always_comb begin
    sample_beat_d = position_q == '0 ? '0 : sample_beat_q;
    for (int unsigned word = 0; word < BeatWords; word++) begin
      if ((word >> sample_shift) == 32'(position_q)) begin
        sample_beat_d[RowSampleW*word+:RowSampleW] =
            row_i.sample[(word&((32'd1<<sample_shift)-1))^32'(sample_swap)];
      end
    end
    for (int unsigned row = 0; row < MaxRowsPerBeat; row++) begin
      if (!paired && 32'(position_q) == row) begin
        sample_beat_d[32'(count_base)+CountW*row+:CountW] = row_i.count;
      end
      if (paired && 32'(position_q) == row / 2) begin
        sample_beat_d[32'(count_base)+CountW*row+:CountW] =
            row % 2 == 0 ? previous_count : row_i.count;
      end
    end
  end

  assign beat_full = position_q == rows_per_beat - 1'b1 || row_last_i;

  assign write_o.beam = target_i.beam;
  assign write_o.level = target_i.level;
  assign write_o.grain = target_i.grain;
  assign write_o.epoch = target_i.epoch;
  assign write_o.beat_addr = target_i.base + (BeatAddrW'(group_q) << target_i.depth_shift) + slot;
  assign write_o.data = sample_beat_d;

  // Accept a row when its beat can leave
  assign row_ready_o = write_ready_i || !beat_full;
  assign take = row_valid_i && row_ready_o;
  assign write_valid_o = row_valid_i && beat_full;

  // Count rows and groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      group_q <= '0;
    end else if (take) begin
      if (row_last_i) begin
        position_q <= '0;
        group_q <= '0;
      end else if (beat_full) begin
        position_q <= '0;
        group_q <= group_q + 1'b1;
      end else begin
        position_q <= position_q + 1'b1;
      end
    end
  end

  // Hold the partial beat
  always_ff @(posedge clk_i) begin
    if (take) begin
      sample_beat_q <= sample_beat_d;
    end
  end

  assign idle_o = position_q == '0;

  `NSP_ASSERT(WriteHeld, write_valid_o && !write_ready_i |=> write_valid_o)
  `NSP_ASSERT(LevelKnown, row_valid_i |-> target_i.level < 2'd3)
  `NSP_ASSERT(RowsOnlyForTarget, row_valid_i |-> target_i.enable)
  `NSP_ASSERT(PairsOnlyAtOddItems, row_valid_i && paired |-> target_i.grain[0])
  `NSP_ASSERT(CountsFitBeat,
              row_valid_i |-> 32'(count_base) + CountW * 32'(rows_per_beat) * 32'(beat_items(
              target_i.level)) <= BeatDataW)

endmodule
