// Open error log entries

`include "nsp_assert.svh"

module nsp_ctrl_log_store
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Store initialization
    input  logic init_i,
    output logic init_done_o,

    // Settings and progress
    input logic [LimitW-1:0] span_max_i,
    input logic [GrainW-1:0] retire_grain_i,

    // Host command to close every open entry
    input  logic close_all_i,
    output logic close_busy_o,

    // One event every cycle once initialized
    output logic                          ready_o,
    input  logic                          event_valid_i,
    input  error_event_t                  event_i,
    input  logic         [EventSpanW-1:0] event_span_i,

    // Closed entries to the queue, which has room for a push in the next cycle
    input  logic       queue_room_i,
    output logic       push_valid_o,
    input  logic       push_ready_i,
    output log_entry_t push_entry_o,

    // Events lost with an entry that found the queue full
    output logic        lost_valid_o,
    output logic [15:0] lost_count_o,

    // Patrol scrub
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o,

    // Store word errors
    output logic               error_valid_o,
    output logic               error_uncorrectable_o,
    output logic               error_scrub_o,
    output logic [DetailW-1:0] error_detail_o
);

  localparam int unsigned WordW = nsp_secded_pkg::DataW;
  localparam int unsigned CodeW = nsp_secded_pkg::CodeW;
  localparam int unsigned ClosingW = 1 + GrainW;
  localparam int unsigned CloseDepth = 8;
  localparam int unsigned CloseLevelW = $clog2(CloseDepth + 1);
  localparam int unsigned ScanStages = 3;
  localparam int unsigned BeamPairW = $clog2(LogBeamPairs);
  localparam int unsigned PlainPairW = $clog2(LogPlainPairs);

  typedef struct packed {
    logic [GrainW-1:0]  first;
    logic [GrainW-1:0]  last;
    logic [GrainW-1:0]  limit;
    logic [15:0]        count;
    logic [DetailW-1:0] detail;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic               scan;
    logic               force_close;
    logic               stored;
    logic [LogKeyW-1:0] key;
    log_pair_t          pair;
    logic [BeamW-1:0]   beam;
    logic [GrainW-1:0]  grain;
    logic [GrainW-1:0]  grain_before;
    logic [GrainW-1:0]  last;
    logic [GrainW-1:0]  limit;
    logic               fresh_full;
    logic [DetailW-1:0] detail;
  } op_t;

  typedef struct packed {
    logic               valid;
    logic               scan;
    logic               stored;
    logic [LogKeyW-1:0] key;
    entry_t             entry;
    logic               push;
    log_entry_t         push_entry;
    logic               error;
    logic               uncorrectable;
  } result_t;

  typedef struct packed {
    logic               valid;
    logic [LogKeyW-1:0] key;
    entry_t             entry;
  } written_t;

  if ($bits(entry_t) != 2 * WordW) begin : gen_width_check
    $fatal(1, "a store entry must fill two SECDED words");
  end

  // Initialization walk
  logic init_busy;
  logic init_done;
  logic [LogKeyW-1:0] init_key;

  nsp_init_walk #(
      .AddrW(LogKeyW)
  ) u_init_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .last_i(LogKeyW'(LogStoreDepth - 1)),
      .busy_o(init_busy),
      .done_o(init_done),
      .addr_o(init_key)
  );

  assign init_done_o = init_done;

  // Register the settings
  logic [GrainW-1:0] span_last_q;
  logic [GrainW-1:0] retire_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_last_q <= '0;
      retire_before_q <= '0;
    end else begin
      span_last_q <= (span_max_i == '0) ? '0 : GrainW'(span_max_i - 1'b1);
      retire_before_q <= retire_grain_i - 1'b1;
    end
  end

  // Take an event in every cycle once initialized
  logic event_take;
  op_t  in_q;

  assign ready_o = init_done;
  assign event_take = event_valid_i && ready_o;

  // Find the event's key
  log_pair_t event_pair;
  logic event_found;
  logic [LogKeyW-1:0] event_key;

  assign event_pair = '{kind: event_i.kind, unit: event_i.unit};

  always_comb begin
    event_found = 1'b0;
    event_key   = '0;
    for (int p = 0; p < LogBeamPairs; p++) begin
      if (LogBeamPairTable[p] == event_pair) begin
        event_found = 1'b1;
        event_key   = LogKeyW'(p * MaxBeams) | LogKeyW'(event_i.beam);
      end
    end
    for (int p = 0; p < LogPlainPairs; p++) begin
      if (LogPlainPairTable[p] == event_pair && event_i.beam == '0) begin
        event_found = 1'b1;
        event_key   = LogKeyW'(LogPlainBase + p);
      end
    end
  end

  // Register the event with its span end and span limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q <= '{
          valid: event_take,
          scan: 1'b0,
          force_close: 1'b0,
          stored: event_found,
          key: event_key,
          pair: event_pair,
          beam: event_i.beam,
          grain: event_i.grain,
          grain_before: event_i.grain - 1'b1,
          last: event_i.grain + GrainW'(event_span_i),
          limit: event_i.grain + span_last_q,
          fresh_full: 1'b0,
          detail: event_i.detail
      };
    end
  end

  // Scan the closing copy on its own read port
  typedef struct packed {
    logic               valid;
    logic               force_close;
    logic [LogKeyW-1:0] key;
  } scan_op_t;

  typedef struct packed {
    logic               force_close;
    logic [LogKeyW-1:0] key;
  } visit_t;

  logic scan_go;
  logic [LogKeyW-1:0] scan_q;
  logic scan_last;
  logic close_all_q;
  scan_op_t s1_q;
  scan_op_t s2_q;
  scan_op_t s3_q;
  logic [CodeW-1:0] closing_read_code;
  logic [CodeW-1:0] closing_raw_q;
  logic [WordW-1:0] closing_decoded;
  logic closing_corrected;
  logic closing_uncorrectable;
  logic closing_open_q;
  logic [GrainW-1:0] closing_last_q;
  logic closing_error_q;
  logic [GrainW-1:0] closing_ahead;
  logic closing_dead;
  logic close_room;
  logic [CloseLevelW-1:0] close_level;
  logic close_push;
  visit_t close_visit;
  logic close_valid;
  logic close_pop;
  visit_t close_head;

  // Leave room in the close queue for every scan read in flight
  assign scan_go   = init_done && (32'(close_level) + ScanStages < CloseDepth);
  assign scan_last = scan_q == LogKeyW'(LogStoreDepth - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      close_all_q <= 1'b0;
    end else if (close_all_i && !close_all_q) begin
      scan_q <= '0;
      close_all_q <= init_done;
    end else if (scan_go) begin
      scan_q <= scan_last ? '0 : scan_q + 1'b1;
      if (scan_last) begin
        close_all_q <= 1'b0;
      end
    end
  end

  // Register the closing word and decode it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      closing_raw_q <= '0;
      closing_open_q <= 1'b0;
      closing_last_q <= '0;
      closing_error_q <= 1'b0;
    end else begin
      s1_q <= '{valid: scan_go, force_close: close_all_q, key: scan_q};
      s2_q <= s1_q;
      s3_q <= s2_q;
      if (s1_q.valid) begin
        closing_raw_q <= closing_read_code;
      end
      closing_open_q  <= closing_decoded[GrainW];
      closing_last_q  <= closing_decoded[GrainW-1:0];
      closing_error_q <= closing_corrected || closing_uncorrectable;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  nsp_secded_72_64_dec u_closing_dec (
      .code_i(closing_raw_q),
      .data_o(closing_decoded),
      .syndrome_o(),
      .corrected_o(closing_corrected),
      .uncorrectable_o(closing_uncorrectable)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Send a dead, forced or damaged key to the pipeline. The visit rereads the whole entry, so a
  // stale or damaged copy costs one visit and the write-back repairs the copy.
  assign closing_ahead = retire_before_q - closing_last_q;
  assign closing_dead = !closing_ahead[GrainW-1] && (closing_ahead != '0);
  assign close_visit = '{force_close: s3_q.force_close, key: s3_q.key};
  assign close_push = s3_q.valid
      && (closing_error_q || (closing_open_q && (closing_dead || s3_q.force_close)));

  nsp_fifo_sync #(
      .Width($bits(visit_t)),
      .Depth(CloseDepth)
  ) u_close_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(close_push),
      .in_ready_o(close_room),
      .in_data_i(close_visit),
      .out_valid_o(close_valid),
      .out_ready_i(close_pop),
      .out_data_o(close_head),
      .level_o(close_level)
  );

  assign close_busy_o = close_all_q || s1_q.force_close || s2_q.force_close
      || s3_q.force_close || close_valid;

  // Visit a queued key, else the scrub's key, in a cycle without an event
  logic visit_free;
  logic scrub_issue;
  logic [LogKeyW-1:0] scrub_q;
  logic scrub_last;
  logic [LogKeyW-1:0] visit_key;
  log_pair_t visit_pair;
  logic [BeamW-1:0] visit_beam;
  logic visit_plain;
  logic [BeamPairW-1:0] visit_beam_pair;
  logic [PlainPairW-1:0] visit_plain_pair;

  assign visit_free  = init_done && !in_q.valid;
  assign close_pop   = visit_free && close_valid;
  assign scrub_issue = visit_free && !close_valid && scrub_req_i;
  assign scrub_last  = scrub_q == LogKeyW'(LogStoreDepth - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q <= '0;
    end else if (scrub_issue) begin
      scrub_q <= scrub_last ? '0 : scrub_q + 1'b1;
    end
  end

  assign scrub_answer_o = '{gnt: scrub_issue, wrapped: scrub_issue && scrub_last};
  assign visit_key = close_valid ? close_head.key : scrub_q;

  // Recover the visited entry's pair and beam from its key
  assign visit_plain = 32'(visit_key) >= LogPlainBase;
  assign visit_beam_pair = BeamPairW'(visit_key >> BeamW);
  assign visit_plain_pair = PlainPairW'(visit_key - LogKeyW'(LogPlainBase));

  always_comb begin
    visit_pair = '0;
    visit_beam = visit_plain ? '0 : visit_key[BeamW-1:0];
    for (int p = 0; p < LogBeamPairs; p++) begin
      if (!visit_plain && visit_beam_pair == BeamPairW'(p)) begin
        visit_pair = LogBeamPairTable[p];
      end
    end
    for (int p = 0; p < LogPlainPairs; p++) begin
      if (visit_plain && visit_plain_pair == PlainPairW'(p)) begin
        visit_pair = LogPlainPairTable[p];
      end
    end
  end

  // Read the key's entry
  op_t read_op;
  op_t p1_q;
  op_t p2_q;
  op_t p3_q;
  logic ram_write;
  logic [LogKeyW-1:0] ram_write_key;
  logic [2*CodeW-1:0] ram_write_code;
  logic [2*CodeW-1:0] ram_read_code;
  logic [2*CodeW-1:0] raw_q;
  result_t w_q;

  logic [GrainW-1:0] fresh_past_limit;

  assign fresh_past_limit = in_q.last - in_q.limit;

  always_comb begin
    read_op = in_q;
    read_op.fresh_full = in_q.stored && !fresh_past_limit[GrainW-1];
    if (close_pop || scrub_issue) begin
      read_op = '0;
      read_op.valid = 1'b1;
      read_op.scan = 1'b1;
      read_op.force_close = close_pop && close_head.force_close;
      read_op.stored = 1'b1;
      read_op.key = visit_key;
      read_op.pair = visit_pair;
      read_op.beam = visit_beam;
    end
  end

  assign ram_write = init_busy || (w_q.valid && w_q.stored);
  assign ram_write_key = init_busy ? init_key : w_q.key;

  nsp_ram_1r1w #(
      .Width(2 * CodeW),
      .Depth(LogStoreDepth)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(ram_write),
      .write_addr_i(ram_write_key),
      .write_data_i(ram_write_code),
      .read_i(read_op.valid && read_op.stored),
      .read_addr_i(read_op.key),
      .read_data_o(ram_read_code)
  );

  // Keep each key's open flag and last grain in a copy for the scan
  logic [WordW-1:0] closing_write_data;
  logic [CodeW-1:0] closing_write_code;

  always_comb begin
    closing_write_data = '0;
    if (!init_busy) begin
      closing_write_data[ClosingW-1:0] = {w_q.entry.count != '0, w_q.entry.last};
    end
  end

  nsp_secded_72_64_enc u_closing_enc (
      .data_i(closing_write_data),
      .code_o(closing_write_code)
  );

  nsp_ram_1r1w #(
      .Width(CodeW),
      .Depth(LogStoreDepth)
  ) u_closing_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(ram_write),
      .write_addr_i(ram_write_key),
      .write_data_i(closing_write_code),
      .read_i(scan_go),
      .read_addr_i(scan_q),
      .read_data_o(closing_read_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q  <= '0;
      p2_q  <= '0;
      p3_q  <= '0;
      raw_q <= '0;
    end else begin
      p1_q <= read_op;
      p2_q <= p1_q;
      p3_q <= p2_q;
      if (p1_q.valid && p1_q.stored) begin
        raw_q <= ram_read_code;
      end
    end
  end

  // Decode the registered words
  logic [1:0][WordW-1:0] decoded;
  logic [1:0] corrected;
  logic [1:0] uncorrectable;

  for (genvar w = 0; w < 2; w++) begin : gen_decode
    /* verilator lint_off PINCONNECTEMPTY */
    nsp_secded_72_64_dec u_dec (
        .code_i(raw_q[w*CodeW+:CodeW]),
        .data_o(decoded[w]),
        .syndrome_o(),
        .corrected_o(corrected[w]),
        .uncorrectable_o(uncorrectable[w])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Pick the newest write of the key that the RAM read missed
  written_t w2_q;
  written_t w3_q;
  written_t w4_q;
  logic [3:0] forward;
  logic [3:0] forward_q;
  entry_t read_entry_q;
  logic read_corrected_q;
  logic read_uncorrectable_q;

  always_comb begin
    forward = '0;
    if (p3_q.valid && p3_q.stored && p3_q.key == p2_q.key) begin
      forward[0] = 1'b1;
    end else if (w_q.valid && w_q.stored && w_q.key == p2_q.key) begin
      forward[1] = 1'b1;
    end else if (w2_q.valid && w2_q.key == p2_q.key) begin
      forward[2] = 1'b1;
    end else if (w3_q.valid && w3_q.key == p2_q.key) begin
      forward[3] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= '0;
      read_entry_q <= '0;
      read_corrected_q <= 1'b0;
      read_uncorrectable_q <= 1'b0;
    end else begin
      forward_q <= (p2_q.valid && p2_q.stored) ? forward : '0;
      read_entry_q <= entry_t'({decoded[1], decoded[0]});
      read_corrected_q <= p2_q.valid && p2_q.stored && (|corrected);
      read_uncorrectable_q <= p2_q.valid && p2_q.stored && (|uncorrectable);
    end
  end

  // Take the forwarded entry, else the read entry. A poisoned entry reads as empty.
  entry_t current;
  logic   read_error;
  logic   read_lost;

  assign read_error = (forward_q == '0) && (read_corrected_q || read_uncorrectable_q);
  assign read_lost  = (forward_q == '0) && read_uncorrectable_q;

  always_comb begin
    current = read_entry_q;
    if (forward_q[0]) current = w_q.entry;
    if (forward_q[1]) current = w2_q.entry;
    if (forward_q[2]) current = w3_q.entry;
    if (forward_q[3]) current = w4_q.entry;
    if (read_lost) current = '0;
  end

  // Compare the event and the retired grain with the entry. Differences are taken modulo 2^32
  // and read as signed.
  logic is_open;
  logic [GrainW-1:0] ahead;
  logic [GrainW-1:0] end_ahead;
  logic [GrainW-1:0] end_past_limit;
  logic [GrainW-1:0] last_past_limit;
  logic [GrainW-1:0] retire_ahead;
  logic after_gap;
  logic reaches_past;
  logic grown_full;
  logic current_full;
  logic current_dead;

  assign is_open = current.count != '0;
  assign ahead = p3_q.grain_before - current.last;
  assign end_ahead = p3_q.last - current.last;
  assign end_past_limit = p3_q.last - current.limit;
  assign last_past_limit = current.last - current.limit;
  assign retire_ahead = retire_before_q - current.last;

  assign after_gap = !ahead[GrainW-1] && (ahead != '0);
  assign reaches_past = !end_ahead[GrainW-1] && (end_ahead != '0);
  assign grown_full = reaches_past && !end_past_limit[GrainW-1];
  assign current_full = !last_past_limit[GrainW-1];
  assign current_dead = !retire_ahead[GrainW-1] && (retire_ahead != '0);

  // The limit stays behind in the store
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic log_entry_t closed(entry_t entry, op_t op);
    log_entry_t out;
    out.kind   = op.pair.kind;
    out.unit   = op.pair.unit;
    out.beam   = op.beam;
    out.first  = entry.first;
    out.last   = entry.last;
    out.count  = entry.count;
    out.detail = entry.detail;
    return out;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Update the entry and decide the push
  entry_t  fresh;
  entry_t  grown;
  result_t result;

  always_comb begin
    fresh = '{
        first: p3_q.grain,
        last: p3_q.last,
        limit: p3_q.limit,
        count: 16'd1,
        detail: p3_q.detail
    };
    grown = current;
    grown.last = reaches_past ? p3_q.last : current.last;
    grown.count = (current.count == 16'(LogCountMax)) ? current.count : current.count + 1'b1;

    result = '0;
    result.valid = p3_q.valid;
    result.scan = p3_q.scan;
    result.stored = p3_q.stored;
    result.key = p3_q.key;
    result.entry = current;
    result.push_entry = closed(current, p3_q);
    result.error = p3_q.valid && read_error;
    result.uncorrectable = read_lost;

    if (p3_q.scan) begin
      if (is_open && (current_full || current_dead || p3_q.force_close) && queue_room_i) begin
        result.push  = 1'b1;
        result.entry = '0;
      end
    end else if (!p3_q.stored) begin
      result.push = p3_q.valid;
      result.push_entry = closed(fresh, p3_q);
    end else if (is_open && (after_gap || current_full || current_dead)) begin
      result.push  = 1'b1;
      result.entry = fresh;
    end else if (is_open) begin
      result.entry = grown;
      if (grown_full) begin
        result.push = 1'b1;
        result.push_entry = closed(grown, p3_q);
        result.entry = '0;
      end
    end else begin
      result.entry = fresh;
      if (p3_q.fresh_full) begin
        result.push = 1'b1;
        result.push_entry = closed(fresh, p3_q);
        result.entry = '0;
      end
    end
  end

  // Write the entry back and push
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_q  <= '0;
      w2_q <= '0;
      w3_q <= '0;
      w4_q <= '0;
    end else begin
      w_q  <= result;
      w2_q <= '{valid: w_q.valid && w_q.stored, key: w_q.key, entry: w_q.entry};
      w3_q <= w2_q;
      w4_q <= w3_q;
    end
  end

  for (genvar w = 0; w < 2; w++) begin : gen_encode
    nsp_secded_72_64_enc u_enc (
        .data_i(init_busy ? '0 : w_q.entry[w*WordW+:WordW]),
        .code_o(ram_write_code[w*CodeW+:CodeW])
    );
  end

  assign push_valid_o = w_q.valid && w_q.push;
  assign push_entry_o = w_q.push_entry;
  assign lost_valid_o = push_valid_o && !push_ready_i;
  assign lost_count_o = w_q.push_entry.count;

  // Report a word error with the store's table and the key
  always_comb begin
    error_detail_o = '0;
    error_detail_o[RamDetailTableLsb+:2] = RamTableLog;
    error_detail_o[LogKeyW-1:0] = w_q.key;
  end

  assign error_valid_o = w_q.valid && w_q.error;
  assign error_uncorrectable_o = w_q.uncorrectable;
  assign error_scrub_o = w_q.scan;

  // Pipeline checks
  `NSP_ASSERT(KeyFitsDetail, LogKeyW <= RamDetailAddrW)
  `NSP_ASSERT(EventsOnlyWhenReady, event_take |-> init_done && !init_busy)
  `NSP_ASSERT(VisitOnlyOnFreePort, close_pop || scrub_issue |-> !in_q.valid)
  `NSP_ASSERT(OneVisitSource, !(close_pop && scrub_issue))
  `NSP_ASSERT(ClosePushHasRoom, close_push |-> close_room)
  `NSP_ASSERT(CloseHeadHeld, close_valid && !close_pop |=> close_valid && $stable(close_head))
  `NSP_ASSERT(ScanKeyInRange, scan_go |-> 32'(scan_q) < LogStoreDepth)
  `NSP_ASSERT(KeyInRange, read_op.valid && read_op.stored |-> 32'(read_op.key) < LogStoreDepth)
  `NSP_ASSERT(ForwardOneSource, $onehot0(forward_q))
  `NSP_ASSERT(ForwardFromLastUpdate, forward_q[0] |-> w_q.key == p3_q.key && w_q.stored)
  `NSP_ASSERT(ForwardFromWrite, forward_q[1] |-> w2_q.key == p3_q.key && w2_q.valid)
  `NSP_ASSERT(ForwardFromOlderWrite, forward_q[2] |-> w3_q.key == p3_q.key && w3_q.valid)
  `NSP_ASSERT(ForwardFromOldestWrite, forward_q[3] |-> w4_q.key == p3_q.key && w4_q.valid)
  `NSP_ASSERT(ScanPushHasRoom, push_valid_o && w_q.scan |-> push_ready_i)
  `NSP_ASSERT(NoOperationDuringInit, init_busy |-> !w_q.valid && !in_q.valid && !s1_q.valid)
  `NSP_ASSERT(LostOnlyFromEvents, lost_valid_o |-> !w_q.scan)
  `NSP_ASSERT(ForcedOnlyFromScan, read_op.force_close |-> read_op.scan)
  `NSP_ASSERT_KNOWN(PushValidKnown, push_valid_o)
  `NSP_ASSERT_KNOWN(ReadyKnown, ready_o)

endmodule
