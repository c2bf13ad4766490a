// Candidate ring checker

`include "nsp_check.svh"

// Follow one accepted entry, chosen freely, until it is written or given up
module nsp_cand_ring_check
  import nsp_pkg::*;
  import nsp_cand_pkg::*;
#(
    parameter int unsigned InflightDepth = 8
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            entry_valid_i,
    input logic                            entry_ready_o,
    input cand_entry_t                     entry_i,
    input logic                            req_valid_o,
    input logic                            req_ready_i,
    input logic                            write_valid_o,
    input logic                            write_ready_i,
    input logic                            response_valid_i,
    input mem_write_response_t             response_i,
    input logic                            retire,
    input logic                            retire_valid_o,
    input logic                [BeamW-1:0] retire_beam_o,
    input logic                            discard_valid_o,
    input logic                            discard_normal_o,
    input logic                [LostW-1:0] discard_lost_o
);

  localparam int unsigned CountW = $clog2(InflightDepth + 1) + 1;

  `NSP_CHECK_START
  `NSP_CHECK_CHOICE(watch, 1)

  logic accept;
  logic pop;
  logic write_fire;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] written_q;
  logic [CountW-1:0] requested_q;
  logic watching_q;
  logic [CountW-1:0] ahead_q;
  cand_entry_t watched_q;
  logic [CountW-1:0] older_q;
  logic acked_q;
  logic watched_pop;

  assign accept = entry_valid_i && entry_ready_o;
  assign pop = retire || discard_valid_o;
  assign write_fire = write_valid_o && write_ready_i;
  assign watched_pop = watching_q && pop && ahead_q == '0;

  // Answer only writes whose request and beat have left
  `NSP_CHECK_ASSUME(ResponseAfterWrite, response_valid_i, written_q != '0 && requested_q != '0)

  // Count entries, requests and responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      written_q <= '0;
      requested_q <= '0;
    end else begin
      count_q <= count_q + CountW'(accept) - CountW'(pop);
      written_q <= written_q + CountW'(write_fire) - CountW'(response_valid_i);
      requested_q <= requested_q + CountW'(req_valid_o && req_ready_i) - CountW'(response_valid_i);
    end
  end

  // Follow the watched entry. Responses come in request order, so once the responses owed to
  // older requests have arrived, every later one answers the watched entry or a younger one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      ahead_q <= '0;
      watched_q <= '0;
      older_q <= '0;
      acked_q <= 1'b0;
    end else if (watching_q) begin
      if (watched_pop) begin
        watching_q <= 1'b0;
      end
      if (pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (response_valid_i && older_q != '0) begin
        older_q <= older_q - 1'b1;
      end
      if (response_valid_i && older_q == '0 && response_i.okay) begin
        acked_q <= 1'b1;
      end
    end else if (accept && watch) begin
      watching_q <= 1'b1;
      ahead_q <= count_q - CountW'(pop);
      watched_q <= entry_i;
      older_q <= requested_q + CountW'(req_valid_o && req_ready_i) - CountW'(response_valid_i);
      acked_q <= 1'b0;
    end
  end

  // Accounting of the table
  `NSP_CHECK(TableBounded, 1'b1, count_q <= CountW'(InflightDepth))
  `NSP_CHECK(LeaveOnlyWhenHeld, pop, count_q != '0)
  `NSP_CHECK(WrittenOrLostNotBoth, 1'b1, !(retire && discard_valid_o))

  // The watched entry leaves once, in order, as written or counted lost
  `NSP_CHECK(WatchedInside, watching_q, ahead_q < count_q)
  `NSP_CHECK(WatchedWrittenAfterAck, watched_pop && retire, acked_q)
  `NSP_CHECK(
      WatchedWrittenReported, watched_pop && retire,
      retire_valid_o == !watched_q.overflow && (watched_q.overflow || retire_beam_o == watched_q.candidate.beam))
  `NSP_CHECK(
      WatchedLostCounted, watched_pop && discard_valid_o,
      discard_normal_o == !watched_q.overflow && discard_lost_o == (watched_q.overflow ? watched_q.lost : LostW'(1)))

endmodule

bind nsp_cand_ring nsp_cand_ring_check #(
    .InflightDepth(InflightDepth)
) u_cand_ring_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .entry_valid_i(entry_valid_i),
    .entry_ready_o(entry_ready_o),
    .entry_i(entry_i),
    .req_valid_o(req_valid_o),
    .req_ready_i(req_ready_i),
    .write_valid_o(write_valid_o),
    .write_ready_i(write_ready_i),
    .response_valid_i(response_valid_i),
    .response_i(response_i),
    .retire(retire),
    .retire_valid_o(retire_valid_o),
    .retire_beam_o(retire_beam_o),
    .discard_valid_o(discard_valid_o),
    .discard_normal_o(discard_normal_o),
    .discard_lost_o(discard_lost_o)
);
