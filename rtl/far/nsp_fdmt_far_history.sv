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

  localparam int unsigned CountRows = nsp_beat_pkg::CountRows;
  localparam int unsigned Level0Rows = nsp_beat_pkg::Level0Rows;
  localparam int unsigned TailBase = nsp_beat_pkg::TailBase;

  logic [BeatDataW-1:0] sample_beat_q;
  logic [BeatDataW-1:0] sample_beat_d;
  logic [BeatDataW-1:0] count_beat_q;
  logic [BeatDataW-1:0] count_beat_d;
  logic [3:0] position_q;
  logic [4:0] count_position_q;
  logic [HistoryGroupW-1:0] group_q;
  logic [HistoryGroupW-1:0] count_group_q;
  logic [3:0] rows_per_beat;
  logic [1:0] sample_shift;
  logic [BeatAddrW-1:0] slot;
  logic sample_full;
  logic count_full;
  logic take;
  logic pending_q;
  history_write_t pending_write_q;
  history_write_t sample_write;
  history_write_t count_write;

  // Derive the level geometry
  always_comb begin
    unique case (target_i.level)
      2'd1: begin
        rows_per_beat = 4'd6;
        sample_shift  = 2'd2;
      end
      2'd2: begin
        rows_per_beat = 4'd12;
        sample_shift  = 2'd1;
      end
      default: begin
        rows_per_beat = 4'd3;
        sample_shift  = 2'd3;
      end
    endcase
  end

  assign slot = BeatAddrW'(target_i.grain) & ((BeatAddrW'(1) << target_i.depth_shift) - 1'b1);

  // Place the row in the beats
  always_comb begin
    sample_beat_d = position_q == '0 ? '0 : sample_beat_q;
    count_beat_d  = count_position_q == '0 ? '0 : count_beat_q;
    for (int unsigned word = 0; word < BeatWords; word++) begin
      if ((word >> sample_shift) == 32'(position_q)) begin
        sample_beat_d[RowSampleW*word+:RowSampleW] = row_i.sample[word&((32'd1<<sample_shift)-1)];
      end
    end
    if (target_i.level == 2'd0) begin
      for (int unsigned row = 0; row < Level0Rows; row++) begin
        if (32'(position_q) == row) begin
          sample_beat_d[TailBase+CountW*row+:CountW] = row_i.count;
        end
      end
    end
    for (int unsigned row = 0; row < CountRows; row++) begin
      if (32'(count_position_q) == row) begin
        count_beat_d[CountW*row+:CountW] = row_i.count;
      end
    end
  end

  assign sample_full = position_q == rows_per_beat - 1'b1 || row_last_i;
  assign count_full = target_i.level != 2'd0
      && (count_position_q == 5'(CountRows - 1) || row_last_i);

  assign sample_write.beat_addr = target_i.base
      + (BeatAddrW'(group_q) << target_i.depth_shift) + slot;
  assign sample_write.data = sample_beat_d;
  assign count_write.beat_addr = target_i.base
      + (BeatAddrW'(target_i.count_group_base + count_group_q) << target_i.depth_shift) + slot;
  assign count_write.data = count_beat_d;

  // Accept a row when its beats can leave
  assign row_ready_o = !pending_q && (write_ready_i || !sample_full);
  assign take = row_valid_i && row_ready_o;

  always_comb begin
    write_valid_o = 1'b0;
    write_o = sample_write;
    if (pending_q) begin
      write_valid_o = 1'b1;
      write_o = pending_write_q;
    end else if (row_valid_i && sample_full) begin
      write_valid_o = 1'b1;
    end
  end

  // Count rows and groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      count_position_q <= '0;
      group_q <= '0;
      count_group_q <= '0;
      pending_q <= 1'b0;
    end else begin
      if (pending_q && write_ready_i) begin
        pending_q <= 1'b0;
      end
      if (take) begin
        pending_q <= count_full;
        if (row_last_i) begin
          position_q <= '0;
          count_position_q <= '0;
          group_q <= '0;
          count_group_q <= '0;
        end else begin
          if (sample_full) begin
            position_q <= '0;
            group_q <= group_q + 1'b1;
          end else begin
            position_q <= position_q + 1'b1;
          end
          if (count_position_q == 5'(CountRows - 1)) begin
            count_position_q <= '0;
            count_group_q <= count_group_q + 1'b1;
          end else begin
            count_position_q <= count_position_q + 1'b1;
          end
        end
      end
    end
  end

  // Hold the partial beats
  always_ff @(posedge clk_i) begin
    if (take) begin
      sample_beat_q <= sample_beat_d;
      count_beat_q <= count_beat_d;
      pending_write_q <= count_write;
    end
  end

  assign idle_o = !pending_q && position_q == '0 && count_position_q == '0;

  `NSP_ASSERT(WriteHeld, write_valid_o && !write_ready_i && pending_q |=> write_valid_o)
  `NSP_ASSERT(LevelKnown, row_valid_i |-> target_i.level < 2'd3)
  `NSP_ASSERT(RowsOnlyForTarget, row_valid_i |-> target_i.enable)

endmodule
