// Boxcar window gains

`include "nsp_assert.svh"

module nsp_boxcar_gain
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Row contexts and item markers from the gather
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  logic         in_marker_i,
    input  item_t        in_item_i,
    input  row_context_t in_row_i,

    // The same, every row with its gains
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output logic         out_marker_o,
    output item_t        out_item_o,
    output row_context_t out_row_o,
    output row_gains_t   out_gains_o
);

  localparam int unsigned EntryW = 1 + $bits(item_t) + $bits(row_context_t);
  localparam int unsigned RootInW = 32;
  localparam int unsigned RootExpW = $clog2(RootInW) - 1;
  localparam int unsigned TagW = 2 + GainIndexW + NumWidths;
  localparam int unsigned CycleW = $clog2(RootSlots / RootUnits + 1);

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [GainIndexW-1:0] index;
    logic [NumWidths-1:0]  passed;
  } tag_t;

  typedef logic [WindowCountW-1:0] window_count_t;

  // Accept a row only when the root sequencer will be free for it
  logic [CycleW-1:0] gap_q;
  logic entry_ready;
  logic accept;
  logic accept_row;

  assign in_ready_o = entry_ready && (in_marker_i || gap_q == '0);
  assign accept = in_valid_i && in_ready_o;
  assign accept_row = accept && !in_marker_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (accept_row) begin
      gap_q <= CycleW'(level_root_cycles(in_item_i.header.level) - 4'd1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - CycleW'(1);
    end
  end

  // Hold rows and markers until their gains are ready
  logic entry_valid;
  logic entry_pop;
  logic [EntryW-1:0] entry;
  logic gains_valid;
  logic gains_ready;
  logic gains_push;
  row_gains_t gains_in;
  row_gains_t gains_head;

  nsp_fifo_sync #(
      .Width(EntryW),
      .Depth(Depth)
  ) u_entries (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(accept),
      .in_ready_o(entry_ready),
      .in_data_i({in_marker_i, in_item_i, in_row_i}),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_data_o(entry),
      .level_o()
  );

  nsp_fifo_sync #(
      .Width($bits(row_gains_t)),
      .Depth(Depth)
  ) u_gains (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(gains_push),
      .in_ready_o(gains_ready),
      .in_data_i(gains_in),
      .out_valid_o(gains_valid),
      .out_ready_i(entry_pop && !out_marker_o),
      .out_data_o(gains_head),
      .level_o()
  );

  assign {out_marker_o, out_item_o, out_row_o} = entry;
  assign out_valid_o = entry_valid && (out_marker_o || gains_valid);
  assign entry_pop = out_valid_o && out_ready_i;

  // Zero the gains beside a marker, because a push into the empty gains queue would
  // otherwise change them while the marker waits
  assign out_gains_o = out_marker_o ? '0 : gains_head;

  // Stage 1: register the counts of the row
  logic [7:1] valid_q;
  logic [LevelW-1:0] level_q[1:7];
  logic [CountW-1:0] min_count_q[1:7];
  logic [VarianceW-1:0] variance_q[1:7];
  logic [CountW-1:0] current_1_q;
  logic [TailLanes-1:0][CountW-1:0] tail_q[1:3];
  logic [RingLanes-1:0][PrefixCountW-1:0] ring_q[1:2];
  logic [PrefixCountW-1:0] record_count_1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[6:1], accept_row};
    end
  end

  always_ff @(posedge clk_i) begin
    level_q[1] <= in_item_i.header.level;
    min_count_q[1] <= in_item_i.min_count;
    variance_q[1] <= in_row_i.record.variance;
    current_1_q <= in_row_i.current.count;
    record_count_1_q <= in_row_i.record.count;
    for (int unsigned lane = 0; lane < TailLanes; lane++) begin
      tail_q[1][lane] <= in_row_i.tail[lane].count;
    end
    for (int unsigned lane = 0; lane < RingLanes; lane++) begin
      ring_q[1][lane] <= in_row_i.ring[lane].count;
    end
    tail_q[2] <= tail_q[1];
    tail_q[3] <= tail_q[2];
    ring_q[2] <= ring_q[1];
    for (int unsigned stage = 2; stage <= 7; stage++) begin
      level_q[stage] <= level_q[stage-1];
      min_count_q[stage] <= min_count_q[stage-1];
      variance_q[stage] <= variance_q[stage-1];
    end
  end

  // Stages 2 to 5: the count of every window ending at this item (aligned) and at the previous
  // one (late). Groups of one and two items add item counts, longer ones take prefix differences.
  logic [PrefixCountW-1:0] prefix_count_2_q;
  logic [PrefixCountW-1:0] previous_count_2_q;
  logic [NarrowGroups-1:0][WindowCountW-1:0] aligned_q[2:5];
  logic [NarrowGroups-1:0][WindowCountW-1:0] late_q[2:5];
  logic [WideWidths-1:0][WindowCountW-1:0] wide_q[3:5];

  always_ff @(posedge clk_i) begin
    logic [PrefixCountW-1:0] difference;
    logic [PrefixCountW-1:0] late_part;
    int unsigned lane;

    // Sum the one- and two-item groups, and the prefix at the end of the item
    aligned_q[2] <= '0;
    late_q[2] <= '0;
    aligned_q[2][0] <= WindowCountW'(current_1_q);
    late_q[2][0] <= WindowCountW'(tail_q[1][0]);
    aligned_q[2][1] <= WindowCountW'(current_1_q) + WindowCountW'(tail_q[1][0]);
    late_q[2][1] <= WindowCountW'(tail_q[1][0]) + WindowCountW'(tail_q[1][1]);
    prefix_count_2_q <= record_count_1_q + PrefixCountW'(current_1_q);
    previous_count_2_q <= record_count_1_q;

    // Subtract the ring prefixes
    aligned_q[3] <= aligned_q[2];
    late_q[3] <= late_q[2];
    for (int unsigned group = 2; group < NarrowGroups; group++) begin
      difference = prefix_count_2_q - ring_q[2][group-2];
      late_part  = previous_count_2_q - ring_q[2][group-2];
      aligned_q[3][group] <= WindowCountW'(difference);
      late_q[3][group] <= WindowCountW'(late_part);
    end
    for (int unsigned wide = 0; wide < WideWidths; wide++) begin
      lane = 1 + 32'(level_q[2]) + wide;
      difference = prefix_count_2_q - ring_q[2][lane];
      wide_q[3][wide] <= WindowCountW'(difference);
    end

    // Add back the count of the item that leaves the late window
    aligned_q[4] <= aligned_q[3];
    late_q[4] <= late_q[3];
    for (int unsigned group = 2; group < NarrowGroups; group++) begin
      late_part = PrefixCountW'(late_q[3][group]) + PrefixCountW'(tail_q[3][group]);
      late_q[4][group] <= WindowCountW'(late_part);
    end
    wide_q[4] <= wide_q[3];

    aligned_q[5] <= aligned_q[4];
    late_q[5] <= late_q[4];
    wide_q[5] <= wide_q[4];
  end

  // Stage 6: scale every count to Q.8 per level sample
  window_count_t [NarrowGroups-1:0] aligned_6_q;
  window_count_t [NarrowGroups-1:0] late_6_q;
  window_count_t [  WideWidths-1:0] wide_6_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < NarrowGroups; group++) begin
      aligned_6_q[group] <= aligned_q[5][group] << (5 + 32'(level_q[5]) - group);
      late_6_q[group] <= late_q[5][group] << (5 + 32'(level_q[5]) - group);
    end
    for (int unsigned lane = 0; lane < WideWidths; lane++) begin
      wide_6_q[lane] <= wide_q[5][lane] << (2 - lane);
    end
  end

  // Stage 7: the search test of every width and the root operands in issue order
  logic [RootSlots-1:0][RootInW-1:0] operands_7_q;
  logic [RootSlots-1:0][GainIndexW-1:0] indexes_7_q;
  logic [RootSlots-1:0] used_7_q;
  logic [NumWidths-1:0] passed_7_q;

  always_ff @(posedge clk_i) begin
    int unsigned   level;
    int unsigned   group;
    window_count_t limit;
    level = 32'(level_q[6]);
    limit = WindowCountW'(min_count_q[6]) << 8;
    operands_7_q <= '0;
    indexes_7_q  <= '0;
    for (int unsigned slot = 0; slot < RootSlots; slot++) begin
      used_7_q[slot] <= slot < 32'(level_roots(level_q[6]));
    end
    operands_7_q[0] <= variance_q[6];
    for (int unsigned index = 0; index < NarrowGroups; index++) begin
      if (index <= 2 + level) begin
        operands_7_q[1+2*index] <= RootInW'(aligned_6_q[index]);
        indexes_7_q[1+2*index] <= GainIndexW'(2 * index);
        operands_7_q[2+2*index] <= RootInW'((late_6_q[index] > aligned_6_q[index]) ?
            late_6_q[index] : aligned_6_q[index]);
        indexes_7_q[2+2*index] <= GainIndexW'(2 * index + 1);
      end
    end
    for (int unsigned lane = 0; lane < WideWidths; lane++) begin
      operands_7_q[7+2*level+lane] <= RootInW'(wide_6_q[lane]);
      indexes_7_q[7+2*level+lane]  <= GainIndexW'(WideGainBase + lane);
    end
    for (int unsigned index = 0; index < NumWidths; index++) begin
      if (index >= NarrowWidths) begin
        passed_7_q[index] <= wide_6_q[index-NarrowWidths] >= limit;
      end else begin
        group = (index + level <= 3) ? 0 : index + level - 3;
        passed_7_q[index] <= aligned_6_q[group] >= limit;
      end
    end
  end

  // Issue four roots a cycle from a shifting operand list
  logic [RootSlots-1:0][RootInW-1:0] operands_q;
  logic [RootSlots-1:0][GainIndexW-1:0] indexes_q;
  logic [RootSlots-1:0] used_q;
  logic [NumWidths-1:0] passed_q;
  logic [CycleW-1:0] cycles_q;
  logic first_q;
  logic issue;
  tag_t [RootUnits-1:0] issue_tag;

  assign issue = cycles_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
      first_q  <= 1'b0;
    end else if (valid_q[7]) begin
      cycles_q <= CycleW'(level_root_cycles(level_q[7]));
      first_q  <= 1'b1;
    end else if (issue) begin
      cycles_q <= cycles_q - CycleW'(1);
      first_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      operands_q <= operands_7_q;
      indexes_q  <= indexes_7_q;
      used_q     <= used_7_q;
      passed_q   <= passed_7_q;
    end else if (issue) begin
      operands_q <= operands_q >> (RootUnits * RootInW);
      indexes_q  <= indexes_q >> (RootUnits * GainIndexW);
      used_q     <= used_q >> RootUnits;
    end
  end

  always_comb begin
    for (int unsigned unit = 0; unit < RootUnits; unit++) begin
      issue_tag[unit].first  = first_q;
      issue_tag[unit].last   = cycles_q == CycleW'(1);
      issue_tag[unit].index  = indexes_q[unit];
      issue_tag[unit].passed = passed_q;
    end
  end

  // Four shared root units. Unit 0 takes the variance in the first cycle of each row, and the
  // slots past a row's last root issue nothing.
  logic [RootUnits-1:0] root_valid;
  tag_t [RootUnits-1:0] root_tag;
  logic [RootUnits-1:0][15:0] root_mant;
  logic [RootUnits-1:0][RootExpW-1:0] root_exp;
  logic [RootUnits-1:0] root_zero;

  for (genvar unit = 0; unit < RootUnits; unit++) begin : gen_root
    nsp_rsqrt #(
        .InW (RootInW),
        .OutW(16),
        .TagW(TagW)
    ) u_root (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(issue && used_q[unit]),
        .in_tag_i(issue_tag[unit]),
        .in_data_i(operands_q[unit]),
        .out_valid_o(root_valid[unit]),
        .out_tag_o(root_tag[unit]),
        .out_mant_o(root_mant[unit]),
        .out_exp_o(root_exp[unit]),
        .out_zero_o(root_zero[unit])
    );
  end

  // Register the roots, with the row's variance root beside every count root
  logic [15:0] variance_mant_q;
  logic [RootExpW-1:0] variance_exp_q;
  logic variance_zero_q;
  logic [RootUnits-1:0] root_valid_q;
  logic root_last_q;
  tag_t [RootUnits-1:0] root_tag_q;
  logic [RootUnits-1:0][15:0] root_mant_q;
  logic [RootUnits-1:0][RootExpW-1:0] root_exp_q;
  logic [RootUnits-1:0] root_zero_q;
  logic [15:0] paired_mant_q;
  logic [RootExpW-1:0] paired_exp_q;
  logic paired_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid_q <= '0;
      root_last_q  <= 1'b0;
    end else begin
      root_valid_q <= root_valid;
      root_valid_q[0] <= root_valid[0] && !root_tag[0].first;
      root_last_q <= root_valid[0] && root_tag[0].last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_valid[0] && root_tag[0].first) begin
      variance_mant_q <= root_mant[0];
      variance_exp_q  <= root_exp[0];
      variance_zero_q <= root_zero[0];
    end
    paired_mant_q <= root_tag[0].first ? root_mant[0] : variance_mant_q;
    paired_exp_q  <= root_tag[0].first ? root_exp[0] : variance_exp_q;
    paired_zero_q <= root_tag[0].first ? root_zero[0] : variance_zero_q;
    root_tag_q    <= root_tag;
    root_mant_q   <= root_mant;
    root_exp_q    <= root_exp;
    root_zero_q   <= root_zero;
  end

  // Multiply each count's root by the variance root
  logic [RootUnits-1:0] product_valid_q;
  logic [RootUnits-1:0][31:0] product_q;
  logic [RootUnits-1:0][GainShiftW-1:0] shift_q;
  logic [RootUnits-1:0] zero_q;
  logic [RootUnits-1:0][GainIndexW-1:0] index_q;
  logic product_last_q;
  logic [NumWidths-1:0] product_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= '0;
      product_last_q  <= 1'b0;
    end else begin
      product_valid_q <= root_valid_q;
      product_last_q  <= root_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned unit = 0; unit < RootUnits; unit++) begin
      product_q[unit] <= paired_mant_q * root_mant_q[unit];
      shift_q[unit] <= GainShiftW'(20) + GainShiftW'(paired_exp_q) + GainShiftW'(root_exp_q[unit]);
      zero_q[unit] <= paired_zero_q || root_zero_q[unit];
      index_q[unit] <= root_tag_q[unit].index;
    end
    product_passed_q <= root_tag_q[0].passed;
  end

  // Round each gain to 16 bits into the row's table, then queue the table
  gain_t [GainEntries-1:0] table_q;
  logic push_q;
  logic [NumWidths-1:0] push_passed_q;

  // Rounding keeps bits 30:15 of the product
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RootUnits-1:0][31:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned unit = 0; unit < RootUnits; unit++) begin
      rounded[unit] = product_q[unit] + 32'h4000;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= product_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned unit = 0; unit < RootUnits; unit++) begin
      if (product_valid_q[unit]) begin
        table_q[index_q[unit]].mant  <= rounded[unit][30:15];
        table_q[index_q[unit]].shift <= shift_q[unit];
        table_q[index_q[unit]].zero  <= zero_q[unit];
      end
    end
    if (product_last_q) begin
      push_passed_q <= product_passed_q;
    end
  end

  assign gains_push = push_q;
  assign gains_in.passed = push_passed_q;
  assign gains_in.gain = table_q;

  `NSP_ASSERT(SequencerFree, valid_q[7] |-> cycles_q <= CycleW'(1))
  `NSP_ASSERT(GainsRoom, gains_push |-> gains_ready)
  `NSP_ASSERT(GainsBehindEntries, gains_valid |-> entry_valid)
  `NSP_ASSERT(RootsBesideUnitZero, root_valid != '0 |-> root_valid[0])
  `NSP_ASSERT(IssueFillsUnitZero, issue |-> used_q[0])
  `NSP_ASSERT(OutputStable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(entry)
                            && $stable(out_gains_o))
  `NSP_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
