// Error log coalescing checker

`include "nsp_check.svh"

// Count the events of one kind, unit and beam, chosen freely, against the entries pushed for them
module nsp_ctrl_log_store_check
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         init_i,
    input logic         init_done_o,
    input logic         close_all_i,
    input logic         close_busy_o,
    input logic         ready_o,
    input logic         event_valid_i,
    input error_event_t event_i,
    input logic         queue_room_i,
    input logic         push_valid_o,
    input logic         push_ready_i,
    input log_entry_t   push_entry_o,
    input logic         scan_push_valid_o,
    input log_entry_t   scan_push_entry_o,
    input logic         error_valid_o,
    input logic         error_uncorrectable_o,
    input logic         copy_error_valid_o,
    input logic         copy_error_uncorrectable_o
);

  localparam int unsigned TallyW = 16;
  localparam int unsigned QuietW = 3;

  // Cycles from an event's take to its entry's write-back, and one more for the scan's copy
  localparam int unsigned QuietCycles = 6;

  `NSP_CHECK_START
  `NSP_CHECK_CONSTANT(watched_kind, $bits(error_kind_e))
  `NSP_CHECK_CONSTANT(watched_unit, $bits(unit_e))
  `NSP_CHECK_CONSTANT(watched_beam, BeamW)

  logic taken;
  logic push_match;
  logic scan_match;
  logic [TallyW-1:0] pushed;
  logic [TallyW-1:0] taken_q;
  logic [TallyW-1:0] pushed_q;
  logic [QuietW-1:0] quiet_q;
  logic armed_q;
  logic busy_q;
  logic damaged_q;
  logic close_done;

  // Initialize the store once after reset, as the control unit does, and keep the log queue
  // open, so that no entry is lost and every forced close is made in one pass
  `NSP_CHECK_ASSUME(InitOnce, init_i, !init_done_o)
  `NSP_CHECK_ASSUME(QueueHasRoom, 1'b1, queue_room_i && push_ready_i)

  // Tally the watched events and the counts of the entries pushed for them
  assign taken = event_valid_i && ready_o && event_i.kind == error_kind_e'(watched_kind)
      && event_i.unit == unit_e'(watched_unit) && event_i.beam == watched_beam;

  // An entry that finds the queue full counts as pushed, because its events are counted as lost
  assign push_match = push_valid_o && push_entry_o.kind == error_kind_e'(watched_kind)
      && push_entry_o.unit == unit_e'(watched_unit) && push_entry_o.beam == watched_beam;
  assign scan_match = scan_push_valid_o && scan_push_entry_o.kind == error_kind_e'(watched_kind)
      && scan_push_entry_o.unit == unit_e'(watched_unit)
      && scan_push_entry_o.beam == watched_beam;
  assign pushed = (push_match ? push_entry_o.count : '0)
      + (scan_match ? scan_push_entry_o.count : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q  <= '0;
      pushed_q <= '0;
    end else begin
      taken_q  <= taken_q + TallyW'(taken);
      pushed_q <= pushed_q + pushed;
    end
  end

  // Arm the final check at a close requested after the watched events have settled. An
  // uncorrectable store word loses its entry's events, which the log reports as a word error, so
  // the check is no longer armed after one.
  assign close_done = busy_q && !close_busy_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
      armed_q <= 1'b0;
      busy_q <= 1'b0;
      damaged_q <= 1'b0;
    end else begin
      damaged_q <= damaged_q || (error_valid_o && error_uncorrectable_o)
          || (copy_error_valid_o && copy_error_uncorrectable_o);
      quiet_q <= taken ? '0 : ((quiet_q == QuietW'(QuietCycles)) ? quiet_q : quiet_q + 1'b1);
      busy_q <= close_busy_o;
      if (taken || close_done || damaged_q) begin
        armed_q <= 1'b0;
      end else if (close_all_i && !close_busy_o && quiet_q == QuietW'(QuietCycles)) begin
        armed_q <= 1'b1;
      end
    end
  end

  // An event is never counted in two entries, and after a close every one sits in an entry
  `NSP_CHECK(CountedAtMostOnce, 1'b1, pushed_q <= taken_q)
  `NSP_CHECK(EventEntryNotEmpty, push_match, push_entry_o.count != '0)
  `NSP_CHECK(ScanEntryNotEmpty, scan_match, scan_push_entry_o.count != '0)
  `NSP_CHECK(AllLandedAfterClose, armed_q && close_done, pushed_q == taken_q)

endmodule

bind nsp_ctrl_log_store nsp_ctrl_log_store_check u_log_store_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_i(init_i),
    .init_done_o(init_done_o),
    .close_all_i(close_all_i),
    .close_busy_o(close_busy_o),
    .ready_o(ready_o),
    .event_valid_i(event_valid_i),
    .event_i(event_i),
    .queue_room_i(queue_room_i),
    .push_valid_o(push_valid_o),
    .push_ready_i(push_ready_i),
    .push_entry_o(push_entry_o),
    .scan_push_valid_o(scan_push_valid_o),
    .scan_push_entry_o(scan_push_entry_o),
    .error_valid_o(error_valid_o),
    .error_uncorrectable_o(error_uncorrectable_o),
    .copy_error_valid_o(copy_error_valid_o),
    .copy_error_uncorrectable_o(copy_error_uncorrectable_o)
);
