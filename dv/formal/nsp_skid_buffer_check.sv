// Skid buffer order checker

`include "nsp_check.svh"

// Follow one accepted item, chosen freely, from the input to the output
module nsp_skid_buffer_check #(
    parameter int unsigned Width = 32
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [Width-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [Width-1:0] out_data_o
);

  localparam int unsigned Capacity = 2;

  `NSP_CHECK_START
  `NSP_CHECK_CHOICE(watch, 1)

  logic push;
  logic pop;
  logic [1:0] count_q;
  logic watching_q;
  logic [1:0] ahead_q;
  logic [Width-1:0] watched_q;
  logic waited_q;
  logic watched_pop;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign watched_pop = watching_q && pop && ahead_q == '0;

  // Count items
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  // Follow the watched item
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      ahead_q <= '0;
      watched_q <= '0;
      waited_q <= 1'b0;
    end else if (watching_q) begin
      if (watched_pop) begin
        watching_q <= 1'b0;
      end
      if (pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      waited_q <= ahead_q == '0 && !out_valid_o;
    end else if (push && watch) begin
      watching_q <= 1'b1;
      ahead_q <= count_q - 2'(pop);
      watched_q <= in_data_i;
      waited_q <= 1'b0;
    end
  end

  // Room and output
  `NSP_CHECK(ReadyBelowCapacity, 1'b1, in_ready_o == (count_q < 2'(Capacity)))
  `NSP_CHECK(OutputOnlyWhenFilled, out_valid_o, count_q != '0)

  // Order and contents of the watched item
  `NSP_CHECK(WatchedInOrder, watched_pop, out_data_o == watched_q)
  `NSP_CHECK(WatchedInside, watching_q, ahead_q < count_q)
  `NSP_CHECK(WatchedReachesHead, watching_q, !waited_q)

endmodule

bind nsp_skid_buffer nsp_skid_buffer_check #(
    .Width(Width)
) u_skid_buffer_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .in_data_i(in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o(out_data_o)
);
