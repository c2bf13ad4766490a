// FIFO order checker

`include "nsp_check.svh"

// Follow one pushed entry, chosen freely, from its push to its pop
module nsp_fifo_sync_check #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              in_valid_i,
    input logic              in_ready_o,
    input logic [ Width-1:0] in_data_i,
    input logic              out_valid_o,
    input logic              out_ready_i,
    input logic [ Width-1:0] out_data_o,
    input logic [LevelW-1:0] level_o
);

  // A pushed entry reaches the output in one cycle from flops and in three from the RAM
  localparam int unsigned Latency = (Width * Depth > 4096) ? 3 : 1;
  localparam int unsigned WaitW = 3;

  `NSP_CHECK_START
  `NSP_CHECK_CHOICE(watch, 1)

  logic push;
  logic pop;
  logic [LevelW-1:0] count_q;
  logic watching_q;
  logic [LevelW-1:0] ahead_q;
  logic [Width-1:0] watched_q;
  logic [WaitW-1:0] wait_q;
  logic watched_pop;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign watched_pop = watching_q && pop && ahead_q == '0;

  // Count entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + LevelW'(push) - LevelW'(pop);
    end
  end

  // Follow the watched entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      ahead_q <= '0;
      watched_q <= '0;
      wait_q <= '0;
    end else if (flush_i) begin
      watching_q <= 1'b0;
    end else if (watching_q) begin
      if (watched_pop) begin
        watching_q <= 1'b0;
      end
      if (pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      wait_q <= (ahead_q == '0 && !out_valid_o) ? wait_q + 1'b1 : '0;
    end else if (push && watch) begin
      watching_q <= 1'b1;
      ahead_q <= count_q - LevelW'(pop);
      watched_q <= in_data_i;
      wait_q <= '0;
    end
  end

  // Level, room and output
  `NSP_CHECK(LevelCounts, 1'b1, level_o == count_q)
  `NSP_CHECK(ReadyBelowDepth, 1'b1, in_ready_o == (count_q < LevelW'(Depth)))
  `NSP_CHECK(OutputOnlyWhenFilled, out_valid_o, count_q != '0)

  // Order and contents of the watched entry
  `NSP_CHECK(WatchedInOrder, watched_pop, out_data_o == watched_q)
  `NSP_CHECK(WatchedInside, watching_q, ahead_q < count_q)
  `NSP_CHECK(WatchedReachesHead, watching_q, wait_q < WaitW'(Latency))

endmodule

bind nsp_fifo_sync nsp_fifo_sync_check #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_sync_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(flush_i),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .in_data_i(in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o(out_data_o),
    .level_o(level_o)
);
