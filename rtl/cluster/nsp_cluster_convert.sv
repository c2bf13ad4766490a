// Cluster hit conversion

`include "nsp_assert.svh"

module nsp_cluster_convert
  import nsp_pkg::*;
  import nsp_cluster_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      enable_i,
    input  settings_t settings_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  hit_beat_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output beat_t     out_o
);

  localparam int unsigned SweepMax = (1 << SweepW) - 1;
  localparam int unsigned WidthMax = (1 << WidthCodeW) - 1;

  logic first_valid_q;
  beat_t first_q;
  logic second_valid_q;
  beat_t second_q;
  logic first_advance;
  logic second_advance;
  logic in_accept;
  logic [LevelW-1:0] level_q;
  logic [GrainW-1:0] grain_q;
  settings_t settings_q;
  settings_t settings;
  beat_t first_d;
  beat_t second_d;

  assign second_advance = !second_valid_q || out_ready_i;
  assign first_advance = !first_valid_q || second_advance;
  assign in_ready_o = enable_i && first_advance;
  assign in_accept = in_valid_i && in_ready_o;

  // Take the settings with each header
  assign settings = in_i.is_header ? settings_i : settings_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      grain_q <= '0;
      settings_q <= '0;
    end else if (in_accept && in_i.is_header) begin
      level_q <= in_i.header.level;
      grain_q <= in_i.header.grain;
      settings_q <= settings;
    end
  end

  // Place the hit in input-sample units
  always_comb begin
    logic [2:0] offset;

    offset = 3'(((4'(in_i.sample) + 4'd1) << level_q) - 4'd1);
    first_d = '0;
    first_d.is_header = in_i.is_header;
    first_d.last = in_i.last;
    first_d.header = in_i.header;
    first_d.settings = settings;
    first_d.snr = in_i.snr;
    first_d.level = level_q;
    first_d.point.sweep = SweepW'(in_i.row) << level_q;
    first_d.point.sample_time = {grain_q, offset};
    first_d.point.width = in_i.width + WidthCodeW'(level_q);
  end

  // Widen the point by the linking lengths. Sweep and width saturate at both ends, and time
  // wraps with the grain index, because times are compared modulo 2^35.
  always_comb begin
    logic [31:0] sweep_sum;
    logic [31:0] width_sum;
    point_t point;

    point = first_q.point;
    second_d = first_q;

    sweep_sum = 32'(point.sweep) + 32'(first_q.settings.link_sweep);
    width_sum = 32'(point.width) + 32'(first_q.settings.link_width);
    second_d.window_high.sweep = (sweep_sum > SweepMax) ? SweepW'(SweepMax) : SweepW'(sweep_sum);
    second_d.window_high.sample_time = point.sample_time + SampleTimeW'(first_q.settings.link_time);
    second_d.window_high.width = (width_sum > WidthMax) ? WidthCodeW'(WidthMax)
        : WidthCodeW'(width_sum);

    second_d.window_low.sweep = (32'(point.sweep) > 32'(first_q.settings.link_sweep))
        ? SweepW'(32'(point.sweep) - 32'(first_q.settings.link_sweep)) : '0;
    second_d.window_low.sample_time = point.sample_time - SampleTimeW'(first_q.settings.link_time);
    second_d.window_low.width = (point.width > first_q.settings.link_width)
        ? point.width - first_q.settings.link_width : '0;
  end

  // Advance both stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      if (first_advance) begin
        first_valid_q <= in_accept;
      end
      if (second_advance) begin
        second_valid_q <= first_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_advance && in_accept) begin
      first_q <= first_d;
    end
    if (second_advance && first_valid_q) begin
      second_q <= second_d;
    end
  end

  assign out_valid_o = second_valid_q;
  assign out_o = second_q;

  `NSP_ASSERT(SampleInItem,
              in_accept && !in_i.is_header |-> (32'(in_i.sample) << level_q) < GrainSamples)
  `NSP_ASSERT(WidthInRange, in_accept && !in_i.is_header |-> 32'(in_i.width) < NumWidths)
  `NSP_ASSERT(NoAcceptWhileDisabled, !enable_i |-> !in_ready_o)
  `NSP_ASSERT(OutHeldUntilReady, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
