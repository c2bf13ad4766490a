// Error log coalescing checker

`include "nsp_check.svh"

// Count the events of one kind, unit and beam, chosen freely, against the entries pushed for them
module nsp_ctrl_log_store_check
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
#(
    parameter  int unsigned BeamPairs   = LogBeamPairs,
    localparam int unsigned PlainBase   = BeamPairs * MaxBeams,
    localparam int unsigned StoreDepth  = PlainBase + LogPlainPairs,
    localparam int unsigned ClosedWords = (StoreDepth + 63) / 64,
    localparam int unsigned WordW       = nsp_secded_pkg::DataW,
    localparam int unsigned CodeW       = nsp_secded_pkg::CodeW,
    localparam int unsigned EntryW      = 2 * WordW,
    localparam int unsigned RepairSlots = 4
) (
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
    input logic         scan_lost_valid_o,
    input logic         error_valid_o,
    input logic         error_uncorrectable_o,
    input logic         copy_error_valid_o,
    input logic         copy_error_uncorrectable_o,

    // Initialization walk and the sources of visited keys
    input logic                                init_busy_i,
    input logic [    LogKeyW-1:0]              scrub_key_i,
    input logic [RepairSlots-1:0]              repair_valid_i,
    input logic [RepairSlots-1:0][LogKeyW-1:0] repair_key_i,

    // Closing scan
    input logic                    pass_start_i,
    input logic                    pass_active_i,
    input logic                    pass_retry_i,
    input logic                    pass_missed_i,
    input logic [2:0]              scan_forced_i,
    input logic [2:0][LogKeyW-1:0] scan_key_i,

    // Events in the four stages ahead of the write-back
    input logic      [3:0]            stage_event_i,
    input log_pair_t [3:0]            stage_pair_i,
    input logic      [3:0][BeamW-1:0] stage_beam_i,

    // Write-back of an entry
    input logic                      write_valid_i,
    input logic [       LogKeyW-1:0] write_key_i,
    input logic [              15:0] write_count_i,
    input logic [64*ClosedWords-1:0] closed_i,
    input logic                      close_set_i,
    input logic [       LogKeyW-1:0] close_key_i,

    // Store and copy RAM ports
    input logic                          ram_write_i,
    input logic [LogKeyW-1:0]            ram_write_key_i,
    input logic [ EntryW-1:0]            ram_write_entry_i,
    input logic                          ram_read_i,
    input logic [LogKeyW-1:0]            ram_read_key_i,
    input logic [        1:0][CodeW-1:0] ram_read_code_i,
    input logic                          copy_read_i,
    input logic [LogKeyW-1:0]            copy_read_key_i,
    input logic [        1:0][CodeW-1:0] copy_read_code_i
);

  localparam int unsigned OutstandingW = 18;
  localparam int unsigned QuietW = 3;

  // An entry holds its first, last and limit grains, its count and its detail, from the top bit
  localparam int unsigned CountLsb = DetailW;

  // Cycles from an event's take to its entry's write-back, and one more for the scan's copy
  localparam int unsigned QuietCycles = 6;

  `NSP_CHECK_START
  `NSP_CHECK_CONSTANT(watched_kind, $bits(error_kind_e))
  `NSP_CHECK_CONSTANT(watched_unit, $bits(unit_e))
  `NSP_CHECK_CONSTANT(watched_beam, BeamW)

  log_pair_t watched_pair;
  logic watched_kept;
  logic [LogKeyW-1:0] watched_key;
  logic taken;
  logic push_match;
  logic scan_match;
  logic [OutstandingW-1:0] pushed;
  logic [OutstandingW-1:0] outstanding_q;
  logic crowded_q;
  logic [QuietW-1:0] quiet_q;
  logic armed_q;
  logic busy_q;
  logic damaged_q;
  logic close_done;

  // Initialize the store once after reset, as the control unit does, and keep the log queue
  // open, so that no entry is lost and every forced close is made in one pass
  `NSP_CHECK_ASSUME(InitOnce, init_i, !init_done_o)
  `NSP_CHECK_ASSUME(QueueHasRoom, 1'b1, queue_room_i && push_ready_i)

  // Find the watched key as the store's key map places it
  assign watched_pair = '{kind: error_kind_e'(watched_kind), unit: unit_e'(watched_unit)};

  always_comb begin
    watched_kept = 1'b0;
    watched_key  = '0;
    for (int p = 0; p < BeamPairs; p++) begin
      if (LogBeamPairTable[p] == watched_pair) begin
        watched_kept = 1'b1;
        watched_key  = LogKeyW'(p * MaxBeams) | LogKeyW'(watched_beam);
      end
    end
    for (int p = 0; p < LogPlainPairs; p++) begin
      if (LogPlainPairTable[p] == watched_pair && watched_beam == '0) begin
        watched_kept = 1'b1;
        watched_key  = LogKeyW'(PlainBase + p);
      end
    end
  end

  // Count the watched events taken less the counts of the entries pushed for them
  assign taken = event_valid_i && ready_o && event_i.kind == watched_pair.kind
      && event_i.unit == watched_pair.unit && event_i.beam == watched_beam;

  // An entry that finds the queue full, or that the scan drops as aged, counts as pushed, because
  // its events are counted as lost
  assign push_match = push_valid_o && push_entry_o.kind == watched_pair.kind
      && push_entry_o.unit == watched_pair.unit && push_entry_o.beam == watched_beam;
  assign scan_match = (scan_push_valid_o || scan_lost_valid_o)
      && scan_push_entry_o.kind == watched_pair.kind
      && scan_push_entry_o.unit == watched_pair.unit && scan_push_entry_o.beam == watched_beam;
  assign pushed = (push_match ? OutstandingW'(push_entry_o.count) : '0)
      + (scan_match ? OutstandingW'(scan_push_entry_o.count) : '0);

  // Stop counting once a key could hold a saturated count, which no longer tells its events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      crowded_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(taken) - pushed;
      crowded_q <= crowded_q || (outstanding_q >= OutstandingW'(LogCountMax));
    end
  end

  // Keep the last entry written to the watched key, which both RAMs return when read
  logic [EntryW-1:0] shadow_q;
  logic [EntryW-1:0] read_shadow_q;
  logic [EntryW-1:0] copy_shadow_q;
  logic read_watched_q;
  logic copy_watched_q;
  logic [1:0][CodeW-1:0] read_expected;
  logic [1:0][CodeW-1:0] copy_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      read_shadow_q <= '0;
      copy_shadow_q <= '0;
      read_watched_q <= 1'b0;
      copy_watched_q <= 1'b0;
    end else begin
      if (ram_write_i && ram_write_key_i == watched_key) begin
        shadow_q <= ram_write_entry_i;
      end
      read_watched_q <= watched_kept && ram_read_i && ram_read_key_i == watched_key;
      copy_watched_q <= watched_kept && copy_read_i && copy_read_key_i == watched_key;
      read_shadow_q  <= shadow_q;
      copy_shadow_q  <= shadow_q;
    end
  end

  logic [1:0] read_flipped;
  logic [1:0] copy_flipped;

  for (genvar w = 0; w < 2; w++) begin : gen_expected
    logic [WordW-1:0] read_data;
    logic [WordW-1:0] copy_data;
    logic [nsp_secded_pkg::CheckW-1:0] read_syndrome;
    logic [nsp_secded_pkg::CheckW-1:0] copy_syndrome;
    logic read_corrected;
    logic copy_corrected;
    logic read_uncorrectable;
    logic copy_uncorrectable;

    nsp_secded_72_64_enc u_read_encode (
        .data_i(read_shadow_q[w*WordW+:WordW]),
        .code_o(read_expected[w])
    );

    nsp_secded_72_64_enc u_copy_encode (
        .data_i(copy_shadow_q[w*WordW+:WordW]),
        .code_o(copy_expected[w])
    );

    nsp_secded_72_64_dec u_read_decode (
        .code_i(ram_read_code_i[w]),
        .data_o(read_data),
        .syndrome_o(read_syndrome),
        .corrected_o(read_corrected),
        .uncorrectable_o(read_uncorrectable)
    );

    nsp_secded_72_64_dec u_copy_decode (
        .code_i(copy_read_code_i[w]),
        .data_o(copy_data),
        .syndrome_o(copy_syndrome),
        .corrected_o(copy_corrected),
        .uncorrectable_o(copy_uncorrectable)
    );

    assign read_flipped[w] = read_corrected || read_uncorrectable;
    assign copy_flipped[w] = copy_corrected || copy_uncorrectable;
  end

  // A read of the watched key returns the word last written to it, as nsp_ram_1r1w does. A word
  // with a flipped bit is excused, because the unit tests flip store bits on purpose. The proof's
  // codec never reports one, so there the lemma is the plain equality.
  `NSP_CHECK_LEMMA(StoreReturnsLastWrite, read_watched_q && read_flipped == '0,
                   ram_read_code_i == read_expected)
  `NSP_CHECK_LEMMA(CopyReturnsLastWrite, copy_watched_q && copy_flipped == '0,
                   copy_read_code_i == copy_expected)

  // Sum the watched events that the store still holds. An entry being written back counts with
  // its new value, and an entry whose closed flag is set or pending counts as empty.
  logic [OutstandingW-1:0] in_stages;
  logic [OutstandingW-1:0] in_store;
  logic [OutstandingW-1:0] held;

  always_comb begin
    in_stages = '0;
    for (int s = 0; s < 4; s++) begin
      if (stage_event_i[s] && stage_pair_i[s] == watched_pair && stage_beam_i[s] == watched_beam)
      begin
        in_stages = in_stages + 1'b1;
      end
    end
  end

  always_comb begin
    in_store = '0;
    if (watched_kept && write_valid_i && write_key_i == watched_key) begin
      in_store = OutstandingW'(write_count_i);
    end else if (watched_kept
                 && !log_key_closed(closed_i[watched_key], close_set_i, close_key_i, watched_key))
    begin
      in_store = OutstandingW'(shadow_q[CountLsb+:16]);
    end
  end

  assign held = in_stages + in_store + pushed;

  // Arm the final check at a close requested after the watched events have settled. An
  // uncorrectable store word loses its entry's events, which the log reports as a word error, so
  // the counts are no longer checked after one.
  logic damaged;
  logic counting;

  assign damaged = damaged_q || (error_valid_o && error_uncorrectable_o)
      || (copy_error_valid_o && copy_error_uncorrectable_o);
  assign counting = !crowded_q && !damaged;
  assign close_done = busy_q && !close_busy_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
      armed_q <= 1'b0;
      busy_q <= 1'b0;
      damaged_q <= 1'b0;
    end else begin
      damaged_q <= damaged;
      quiet_q <= taken ? '0 : ((quiet_q == QuietW'(QuietCycles)) ? quiet_q : quiet_q + 1'b1);
      busy_q <= close_busy_o;
      if (taken || close_done || damaged) begin
        armed_q <= 1'b0;
      end else if (close_all_i && !close_busy_o && init_done_o
                   && quiet_q == QuietW'(QuietCycles)) begin
        armed_q <= 1'b1;
      end
    end
  end

  // An event is never counted in two entries, and after a close every one sits in an entry
  `NSP_CHECK(CountedAtMostOnce, counting, pushed <= outstanding_q)
  `NSP_CHECK(EventEntryNotEmpty, push_match, push_entry_o.count != '0)
  `NSP_CHECK(ScanEntryNotEmpty, scan_match, scan_push_entry_o.count != '0)
  `NSP_CHECK(AllLandedAfterClose, armed_q && close_done && counting, outstanding_q == '0)

  // As helpers, the walk has ended before events are taken, and every outstanding event is in a
  // stage, in the store or in a push
  `NSP_CHECK(WalkEndsFirst, init_busy_i, !init_done_o)
  `NSP_CHECK(NothingBeforeInit, !init_done_o, outstanding_q == '0)
  `NSP_CHECK(WriteKeyInStore, ram_write_i, 32'(ram_write_key_i) < StoreDepth)
  `NSP_CHECK(ReadKeyInStore, ram_read_i, 32'(ram_read_key_i) < StoreDepth)
  `NSP_CHECK(ScanKeyInStore, 1'b1, 32'(copy_read_key_i) < StoreDepth)
  `NSP_CHECK(ScrubKeyInStore, 1'b1, 32'(scrub_key_i) < StoreDepth)

  for (genvar slot = 0; slot < RepairSlots; slot++) begin : gen_repair
    `NSP_CHECK(RepairKeyInStore, repair_valid_i[slot], 32'(repair_key_i[slot]) < StoreDepth)
  end
  `NSP_CHECK(OutstandingHeld, counting, outstanding_q == held)
  `NSP_CHECK(ArmedAfterStages, armed_q, in_stages == '0 && init_done_o)

  // Follow the close pass over the watched key. Once a forced visit leaves it without a miss, its
  // entry stays empty while the check is armed. A pass that misses a key runs again.
  logic visited_q;
  logic swept_q;
  logic ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visited_q <= 1'b0;
      swept_q   <= 1'b0;
    end else if (pass_start_i) begin
      visited_q <= 1'b0;
      swept_q   <= 1'b0;
    end else if (scan_forced_i[2] && scan_key_i[2] == watched_key) begin
      visited_q <= 1'b1;
      swept_q   <= !pass_missed_i;
    end
  end

  always_comb begin
    ahead = pass_active_i && copy_read_key_i <= watched_key;
    for (int s = 0; s < 3; s++) begin
      ahead = ahead || (scan_forced_i[s] && scan_key_i[s] == watched_key);
    end
  end

  `NSP_CHECK(ArmedPassReaches, armed_q && watched_kept, ahead || visited_q)
  `NSP_CHECK(ArmedVisitSweeps, armed_q && visited_q, swept_q || pass_retry_i)
  `NSP_CHECK(ArmedSweptEmpty, armed_q && swept_q, in_store == '0)

endmodule

bind nsp_ctrl_log_store nsp_ctrl_log_store_check #(
    .BeamPairs(BeamPairs)
) u_log_store_check (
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
    .scan_lost_valid_o(scan_lost_valid_o),
    .error_valid_o(error_valid_o),
    .error_uncorrectable_o(error_uncorrectable_o),
    .copy_error_valid_o(copy_error_valid_o),
    .copy_error_uncorrectable_o(copy_error_uncorrectable_o),
    .init_busy_i(init_busy),
    .pass_start_i((close_all_i && !close_all_q) || close_restart),
    .pass_active_i(close_all_q),
    .pass_retry_i(close_retry_q),
    .pass_missed_i(close_missed),
    .scan_forced_i({
      s3_q.valid && s3_q.force_close, s2_q.valid && s2_q.force_close, s1_q.valid && s1_q.force_close
    }),
    .scan_key_i({s3_q.key, s2_q.key, s1_q.key}),
    .scrub_key_i(scrub_q),
    .repair_valid_i(repair_valid_q),
    .repair_key_i({repair_key_q[3], repair_key_q[2], repair_key_q[1], repair_key_q[0]}),
    .stage_event_i({
      p3_q.valid && !p3_q.scan, p2_q.valid && !p2_q.scan, p1_q.valid && !p1_q.scan, in_q.valid
    }),
    .stage_pair_i({p3_q.pair, p2_q.pair, p1_q.pair, in_q.pair}),
    .stage_beam_i({p3_q.beam, p2_q.beam, p1_q.beam, in_q.beam}),
    .write_valid_i(w_q.valid && w_q.stored),
    .write_key_i(w_q.key),
    .write_count_i(w_q.entry.count),
    .closed_i(closed_q),
    .close_set_i(close_set_q),
    .close_key_i(close_key_q),
    .ram_write_i(ram_write),
    .ram_write_key_i(ram_write_key),
    .ram_write_entry_i(init_busy ? '0 : w_q.entry),
    .ram_read_i(read_op.valid && read_op.stored),
    .ram_read_key_i(read_op.key),
    .ram_read_code_i(ram_read_code),
    .copy_read_i(init_done),
    .copy_read_key_i(scan_q),
    .copy_read_code_i(copy_read_code)
);
