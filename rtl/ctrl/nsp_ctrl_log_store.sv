// Open error log entries

`include "nsp_assert.svh"

// The formal proof keeps fewer beam pairs, which shortens the store and its initialization. The
// events of the other pairs are then pushed at once, as events outside both tables are.
module nsp_ctrl_log_store
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
#(
    parameter int unsigned BeamPairs = LogBeamPairs
) (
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

    // Closed entries to the queue, one from the events and one from the scan in a cycle. The queue
    // has room for every push of the next four cycles while queue_room_i is high.
    input  logic       queue_room_i,
    output logic       push_valid_o,
    input  logic       push_ready_i,
    output log_entry_t push_entry_o,
    output logic       scan_push_valid_o,
    output log_entry_t scan_push_entry_o,

    // Events lost with an entry that found the queue full, and with an aged entry that the scan
    // dropped, whose count is that of scan_push_entry_o
    output logic        lost_valid_o,
    output logic [15:0] lost_count_o,
    output logic        scan_lost_valid_o,

    // Patrol scrub
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o,

    // Store word errors
    output logic               error_valid_o,
    output logic               error_uncorrectable_o,
    output logic               error_scrub_o,
    output logic [DetailW-1:0] error_detail_o,
    output logic [LogKeyW-1:0] error_key_o,

    // Word errors of the scan's copy
    output logic               copy_error_valid_o,
    output logic               copy_error_uncorrectable_o,
    output logic [LogKeyW-1:0] copy_error_key_o
);

  localparam int unsigned WordW = nsp_secded_pkg::DataW;
  localparam int unsigned CodeW = nsp_secded_pkg::CodeW;
  localparam int unsigned RepairSlots = 4;
  localparam int unsigned SlotW = $clog2(RepairSlots);
  localparam int unsigned BeamPairW = $clog2(LogBeamPairs);
  localparam int unsigned PlainPairW = $clog2(LogPlainPairs);
  localparam int unsigned PlainBase = BeamPairs * MaxBeams;
  localparam int unsigned StoreDepth = PlainBase + LogPlainPairs;
  localparam int unsigned StoreKeyW = $clog2(StoreDepth);
  localparam int unsigned ClosedWords = (StoreDepth + 63) / 64;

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
    logic               repair;
    logic [SlotW-1:0]   slot;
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
    logic               repair;
    logic [SlotW-1:0]   slot;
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

  typedef struct packed {
    logic               valid;
    logic [LogKeyW-1:0] key;
  } written_key_t;

  typedef struct packed {
    log_pair_t        pair;
    logic [BeamW-1:0] beam;
  } key_owner_t;

  if ($bits(entry_t) != 2 * WordW) begin : gen_width_check
    $fatal(1, "a store entry must fill two SECDED words");
  end

  // Recover the pair and beam that own a key
  function automatic key_owner_t key_owner(logic [LogKeyW-1:0] key);
    key_owner_t owner;
    logic plain;
    logic [BeamPairW-1:0] beam_pair;
    logic [PlainPairW-1:0] plain_pair;
    plain = 32'(key) >= PlainBase;
    beam_pair = BeamPairW'(key >> BeamW);
    plain_pair = PlainPairW'(key - LogKeyW'(PlainBase));
    owner.pair = '0;
    owner.beam = plain ? '0 : key[BeamW-1:0];
    for (int p = 0; p < BeamPairs; p++) begin
      if (!plain && beam_pair == BeamPairW'(p)) begin
        owner.pair = LogBeamPairTable[p];
      end
    end
    for (int p = 0; p < LogPlainPairs; p++) begin
      if (plain && plain_pair == PlainPairW'(p)) begin
        owner.pair = LogPlainPairTable[p];
      end
    end
    return owner;
  endfunction

  // Form a queue entry. The limit stays behind in the store.
  function automatic log_entry_t closed(key_owner_t owner, logic [GrainW-1:0] first,
                                        logic [GrainW-1:0] last, logic [15:0] count,
                                        logic [DetailW-1:0] detail);
    log_entry_t out;
    out.kind   = owner.pair.kind;
    out.unit   = owner.pair.unit;
    out.beam   = owner.beam;
    out.first  = first;
    out.last   = last;
    out.count  = count;
    out.detail = detail;
    return out;
  endfunction

  // Tell whether an event's grain has passed a last grain by two, given the grain before it. A
  // last grain that lies 2^30 grains or more after the event counts as passed too, so that an
  // event never joins an entry half the grain wrap away. Differences are taken modulo 2^32.
  function automatic logic passed(logic [GrainW-1:0] previous, logic [GrainW-1:0] last);
    logic [GrainW-1:0] distance;
    distance = previous - last;
    return (distance != '0) && (distance[GrainW-1-:2] != 2'b11);
  endfunction

  // Tell whether the retired grain has passed a last grain by two, given the grain before it. A
  // last grain ahead of the retired grain is not passed, however far ahead, because a forward
  // sequence jump opens entries far ahead of the items still in flight.
  function automatic logic retire_passed(logic [GrainW-1:0] retire_before, logic [GrainW-1:0] last);
    logic [GrainW-1:0] distance;
    distance = retire_before - last;
    return !distance[GrainW-1] && (distance != '0);
  endfunction

  // Tell whether the retired grain has passed a last grain by more than 2^30
  function automatic logic aged(logic [GrainW-1:0] retire_before, logic [GrainW-1:0] last);
    logic [GrainW-1:0] distance;
    distance = retire_before - last;
    return !distance[GrainW-1] && (distance >= GrainW'(1 << 30));
  endfunction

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
      .last_i(LogKeyW'(StoreDepth - 1)),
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
    for (int p = 0; p < BeamPairs; p++) begin
      if (LogBeamPairTable[p] == event_pair) begin
        event_found = 1'b1;
        event_key   = LogKeyW'(p * MaxBeams) | LogKeyW'(event_i.beam);
      end
    end
    for (int p = 0; p < LogPlainPairs; p++) begin
      if (LogPlainPairTable[p] == event_pair && event_i.beam == '0) begin
        event_found = 1'b1;
        event_key   = LogKeyW'(PlainBase + p);
      end
    end
  end

  // Register the event. Its span end and span limit are formed in the next stage, because the
  // event arrives late in the cycle, so the last grain holds the span until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q <= '{
          valid: event_take,
          scan: 1'b0,
          force_close: 1'b0,
          repair: 1'b0,
          slot: '0,
          stored: event_found,
          key: event_key,
          pair: event_pair,
          beam: event_i.beam,
          grain: event_i.grain,
          grain_before: '0,
          last: GrainW'(event_span_i),
          limit: '0,
          fresh_full: 1'b0,
          detail: event_i.detail
      };
    end
  end

  // Event pipeline registers, declared ahead of the scan that checks them
  op_t read_op;
  op_t p1_q;
  op_t p2_q;
  op_t p3_q;
  result_t w_q;
  written_t w2_q;
  written_t w3_q;
  written_key_t w4_q;
  logic [64*ClosedWords-1:0] closed_q;
  logic scan_close;
  logic close_set_q;
  logic [LogKeyW-1:0] close_key_q;

  // Scan the copy on its own read port, one key in every cycle
  typedef struct packed {
    logic               valid;
    logic               force_close;
    logic [LogKeyW-1:0] key;
  } scan_op_t;

  logic [LogKeyW-1:0] scan_q;
  logic scan_last;
  logic close_all_q;
  logic close_retry_q;
  logic close_missed;
  logic close_restart;
  logic forced_in_flight;
  scan_op_t s1_q;
  scan_op_t s2_q;
  scan_op_t s3_q;
  logic [1:0][CodeW-1:0] copy_read_code;
  logic [1:0][CodeW-1:0] copy_raw_q;
  logic [1:0][WordW-1:0] copy_decoded;
  logic [1:0] copy_corrected;
  logic [1:0] copy_uncorrectable;
  entry_t copy_q;
  logic copy_closed_q;
  logic copy_error_q;
  logic copy_lost_q;

  assign scan_last = scan_q == LogKeyW'(StoreDepth - 1);

  // Start the close pass again once the log queue has room, when it left an open entry behind
  assign close_restart = close_retry_q && !close_all_q && !forced_in_flight && queue_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      close_all_q <= 1'b0;
    end else if ((close_all_i && !close_all_q) || close_restart) begin
      scan_q <= '0;
      close_all_q <= init_done;
    end else if (init_done) begin
      scan_q <= scan_last ? '0 : scan_q + 1'b1;
      if (scan_last) begin
        close_all_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_retry_q <= 1'b0;
    end else if (close_missed) begin
      close_retry_q <= 1'b1;
    end else if ((close_all_i && !close_all_q) || close_restart) begin
      close_retry_q <= 1'b0;
    end
  end

  // Register the copy, decode it and read the key's closed flag with the sets in flight. A pass
  // that starts while the scan reads key 0 reads it again in the next cycle, so the push of the
  // first read and the flag set that follows it are both passed to the second.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      copy_raw_q <= '0;
      copy_q <= '0;
      copy_closed_q <= 1'b0;
      copy_error_q <= 1'b0;
      copy_lost_q <= 1'b0;
    end else begin
      s1_q <= '{valid: init_done, force_close: close_all_q, key: scan_q};
      s2_q <= s1_q;
      s3_q <= s2_q;
      if (s1_q.valid) begin
        copy_raw_q <= copy_read_code;
      end
      copy_q <= entry_t'({copy_decoded[1], copy_decoded[0]});
      copy_closed_q <= log_key_closed(closed_q[s2_q.key], close_set_q, close_key_q, s2_q.key)
          || (scan_close && s3_q.key == s2_q.key);
      copy_error_q <= (copy_corrected != '0) || (copy_uncorrectable != '0);
      copy_lost_q <= copy_uncorrectable != '0;
    end
  end

  for (genvar w = 0; w < 2; w++) begin : gen_copy_decode
    /* verilator lint_off PINCONNECTEMPTY */
    nsp_secded_72_64_dec u_dec (
        .code_i(copy_raw_q[w]),
        .data_o(copy_decoded[w]),
        .syndrome_o(),
        .corrected_o(copy_corrected[w]),
        .uncorrectable_o(copy_uncorrectable[w])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Keep a closed flag per key in flops. The scan sets it when it pushes an entry from its copy,
  // and every write-back of the key clears it, so the scan closes an entry without a write to the
  // entry RAM, whose write port the events use in every cycle.
  //
  // Set the flag a cycle after the push, so that the push decision drives one flop and not every
  // flag of the store. Both reads of the flags take the pending set. No write-back of the key can
  // meet the set, because the scan closes no key that the event pipeline holds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_set_q <= 1'b0;
      close_key_q <= '0;
    end else begin
      close_set_q <= scan_close;
      close_key_q <= s3_q.key;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < ClosedWords; w++) begin
        closed_q[64*w+:64] <= '0;
      end
    end else begin
      if (w_q.valid && w_q.stored) begin
        closed_q[w_q.key] <= 1'b0;
      end
      if (close_set_q) begin
        closed_q[close_key_q] <= 1'b1;
      end
    end
  end

  // Hold off a key that the event pipeline is updating or has written since the copy was read
  logic scan_conflict;

  assign scan_conflict = (p2_q.valid && p2_q.stored && p2_q.key == s3_q.key)
      || (p3_q.valid && p3_q.stored && p3_q.key == s3_q.key)
      || (w_q.valid && w_q.stored && w_q.key == s3_q.key)
      || (w2_q.valid && w2_q.key == s3_q.key)
      || (w3_q.valid && w3_q.key == s3_q.key)
      || (w4_q.valid && w4_q.key == s3_q.key);

  // Close a dead or forced entry straight from the copy. While the queue has no room, drop an
  // aged entry and count its events as lost, so that the queue does not hold it until the retired
  // grain lies half the wrap past it and it reads as ahead again.
  logic copy_open;
  logic copy_aged;
  logic [GrainW-1:0] copy_past_limit;
  logic scan_wants;
  key_owner_t scan_owner;
  logic scan_push_q;
  logic scan_lost_q;
  logic scan_forced_q;
  log_entry_t scan_entry_q;

  assign copy_open = s3_q.valid && !copy_lost_q && !copy_closed_q && (copy_q.count != '0);
  assign copy_aged = aged(retire_before_q, copy_q.last);
  assign copy_past_limit = copy_q.last - copy_q.limit;
  assign scan_wants = copy_open && (s3_q.force_close || !copy_past_limit[GrainW-1] || retire_passed(
      retire_before_q, copy_q.last
  ));
  assign scan_close = scan_wants && !scan_conflict && (queue_room_i || copy_aged);
  assign scan_owner = key_owner(s3_q.key);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_push_q   <= 1'b0;
      scan_lost_q   <= 1'b0;
      scan_forced_q <= 1'b0;
      scan_entry_q  <= '0;
    end else begin
      scan_push_q   <= scan_close && queue_room_i;
      scan_lost_q   <= scan_close && !queue_room_i;
      scan_forced_q <= scan_close && s3_q.force_close;
      scan_entry_q  <= closed(scan_owner, copy_q.first, copy_q.last, copy_q.count, copy_q.detail);
    end
  end

  assign scan_push_valid_o = scan_push_q;
  assign scan_push_entry_o = scan_entry_q;
  assign scan_lost_valid_o = scan_lost_q;

  // Keep the keys of damaged copy words until a visit has rewritten them. A key already kept is
  // not reported again, so each damaged word is reported once.
  logic [RepairSlots-1:0] repair_valid_q;
  logic [RepairSlots-1:0] repair_sent_q;
  logic [RepairSlots-1:0] repair_force_q;
  logic [LogKeyW-1:0] repair_key_q[RepairSlots];
  logic repair_known;
  logic repair_free;
  logic [SlotW-1:0] repair_free_slot;
  logic repair_found;
  logic repair_ready;
  logic [SlotW-1:0] repair_slot;
  logic repair_pop;
  logic repair_done;

  always_comb begin
    repair_known = 1'b0;
    repair_free = 1'b0;
    repair_free_slot = '0;
    repair_ready = 1'b0;
    repair_slot = '0;
    for (int s = RepairSlots - 1; s >= 0; s--) begin
      if (repair_valid_q[s] && repair_key_q[s] == s3_q.key) begin
        repair_known = 1'b1;
      end
      if (!repair_valid_q[s]) begin
        repair_free = 1'b1;
        repair_free_slot = SlotW'(s);
      end
      if (repair_valid_q[s] && !repair_sent_q[s]) begin
        repair_ready = 1'b1;
        repair_slot  = SlotW'(s);
      end
    end
  end

  assign repair_found = s3_q.valid && copy_error_q && !repair_known && repair_free;
  assign repair_done  = w_q.valid && w_q.repair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= '0;
      repair_sent_q  <= '0;
      repair_force_q <= '0;
    end else begin
      if (repair_done) begin
        repair_valid_q[w_q.slot] <= 1'b0;
      end
      if (repair_pop) begin
        repair_sent_q[repair_slot] <= 1'b1;
      end
      if (repair_found) begin
        repair_valid_q[repair_free_slot] <= 1'b1;
        repair_sent_q[repair_free_slot]  <= 1'b0;
        repair_force_q[repair_free_slot] <= s3_q.force_close;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (repair_found) begin
      repair_key_q[repair_free_slot] <= s3_q.key;
    end
  end

  // Report a damaged copy word once, when the scan keeps its key
  assign copy_error_valid_o = repair_found;
  assign copy_error_uncorrectable_o = copy_lost_q;
  assign copy_error_key_o = s3_q.key;

  // Note a forced close that the pass could not make, so that the pass runs again
  logic visit_blocked;

  assign close_missed = (s3_q.valid && s3_q.force_close
      && ((scan_wants && !scan_close) || (copy_lost_q && !repair_found))) || visit_blocked;

  // Visit a damaged key, else the scrub's key, in a cycle without an event
  logic visit_free;
  logic scrub_issue;
  logic [LogKeyW-1:0] scrub_q;
  logic scrub_last;
  logic [LogKeyW-1:0] visit_key;
  key_owner_t visit_owner;

  assign visit_free  = init_done && !in_q.valid;
  assign repair_pop  = visit_free && repair_ready;
  assign scrub_issue = visit_free && !repair_ready && scrub_req_i;
  assign scrub_last  = scrub_q == LogKeyW'(StoreDepth - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q <= '0;
    end else if (scrub_issue) begin
      scrub_q <= scrub_last ? '0 : scrub_q + 1'b1;
    end
  end

  assign scrub_answer_o = '{gnt: scrub_issue, wrapped: scrub_issue && scrub_last};
  assign visit_key = repair_ready ? repair_key_q[repair_slot] : scrub_q;
  assign visit_owner = key_owner(visit_key);

  // Read the key's entry
  logic ram_write;
  logic [LogKeyW-1:0] ram_write_key;
  logic [1:0][CodeW-1:0] ram_write_code;
  logic [1:0][CodeW-1:0] ram_read_code;
  logic [1:0][CodeW-1:0] raw_q;
  // Form the event's span end and span limit. A new entry is full at once when its span reaches
  // the span limit.
  always_comb begin
    read_op = in_q;
    read_op.grain_before = in_q.grain - 1'b1;
    read_op.last = in_q.grain + in_q.last;
    read_op.limit = in_q.grain + span_last_q;
    read_op.fresh_full = in_q.stored && (in_q.last >= span_last_q);
    if (repair_pop || scrub_issue) begin
      read_op = '0;
      read_op.valid = 1'b1;
      read_op.scan = 1'b1;
      read_op.force_close = repair_pop && repair_force_q[repair_slot];
      read_op.repair = repair_pop;
      read_op.slot = repair_slot;
      read_op.stored = 1'b1;
      read_op.key = visit_key;
      read_op.pair = visit_owner.pair;
      read_op.beam = visit_owner.beam;
    end
  end

  assign ram_write = init_busy || (w_q.valid && w_q.stored);
  assign ram_write_key = init_busy ? init_key : w_q.key;

  nsp_ram_1r1w #(
      .Width(2 * CodeW),
      .Depth(StoreDepth)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(ram_write),
      .write_addr_i(StoreKeyW'(ram_write_key)),
      .write_data_i(ram_write_code),
      .read_i(read_op.valid && read_op.stored),
      .read_addr_i(StoreKeyW'(read_op.key)),
      .read_data_o(ram_read_code)
  );

  // Keep a copy of every entry for the scan, written with every write-back
  nsp_ram_1r1w #(
      .Width(2 * CodeW),
      .Depth(StoreDepth)
  ) u_copy_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(ram_write),
      .write_addr_i(StoreKeyW'(ram_write_key)),
      .write_data_i(ram_write_code),
      .read_i(init_done),
      .read_addr_i(StoreKeyW'(scan_q)),
      .read_data_o(copy_read_code)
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
        .code_i(raw_q[w]),
        .data_o(decoded[w]),
        .syndrome_o(),
        .corrected_o(corrected[w]),
        .uncorrectable_o(uncorrectable[w])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Pick the newest write of the key that the RAM read missed, and read the key's closed flag
  logic [3:0] forward;
  logic [3:0] forward_q;
  entry_t earlier;
  entry_t earlier_q;
  logic earlier_gone_q;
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

  // Select the older writes here and leave only the latest update for the next stage, which
  // holds the long decision path
  always_comb begin
    earlier = entry_t'({decoded[1], decoded[0]});
    if (forward[1]) earlier = w_q.entry;
    if (forward[2]) earlier = w2_q.entry;
    if (forward[3]) earlier = w3_q.entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= '0;
      earlier_q <= '0;
      earlier_gone_q <= 1'b0;
      read_corrected_q <= 1'b0;
      read_uncorrectable_q <= 1'b0;
    end else begin
      forward_q <= (p2_q.valid && p2_q.stored) ? forward : '0;
      earlier_q <= earlier;
      earlier_gone_q <= (forward[3:1] == '0) && ((|uncorrectable)
          || log_key_closed(closed_q[p2_q.key], close_set_q, close_key_q, p2_q.key));
      read_corrected_q <= p2_q.valid && p2_q.stored && (|corrected);
      read_uncorrectable_q <= p2_q.valid && p2_q.stored && (|uncorrectable);
    end
  end

  // Take the latest update, else the older write or the read entry. A poisoned entry and an entry
  // that the scan has pushed are gone and count as empty. A forwarded entry is newer than any
  // push of the scan.
  entry_t current;
  logic   current_gone;
  logic   read_error;
  logic   read_lost;

  assign current = forward_q[0] ? w_q.entry : earlier_q;
  assign current_gone = !forward_q[0] && earlier_gone_q;
  assign read_error = (forward_q == '0) && (read_corrected_q || read_uncorrectable_q);
  assign read_lost = (forward_q == '0) && read_uncorrectable_q;

  // Compare the event and the retired grain with both candidates for the entry, the latest update
  // and the older write or read entry, and select the outcome afterwards, so that the forward
  // select and its fanout do not lead the subtracts. Differences are taken modulo 2^32 and read
  // as signed.
  entry_t [1:0] candidate;
  logic [1:0] candidate_after_gap;
  logic [1:0] candidate_reaches_past;
  logic [1:0] candidate_grown_full;
  logic [1:0] candidate_full;
  logic [1:0] candidate_dead;
  logic is_open;
  logic after_gap;
  logic reaches_past;
  logic grown_full;
  logic current_full;
  logic current_dead;

  assign candidate[0] = earlier_q;
  assign candidate[1] = w_q.entry;

  always_comb begin
    logic [GrainW-1:0] end_ahead;
    logic [GrainW-1:0] end_past_limit;
    logic [GrainW-1:0] last_past_limit;

    for (int c = 0; c < 2; c++) begin
      end_ahead = p3_q.last - candidate[c].last;
      end_past_limit = p3_q.last - candidate[c].limit;
      last_past_limit = candidate[c].last - candidate[c].limit;
      candidate_after_gap[c] = passed(p3_q.grain_before, candidate[c].last);
      candidate_reaches_past[c] = !end_ahead[GrainW-1] && (end_ahead != '0);
      candidate_grown_full[c] = candidate_reaches_past[c] && !end_past_limit[GrainW-1];
      candidate_full[c] = !last_past_limit[GrainW-1];
      candidate_dead[c] = retire_passed(retire_before_q, candidate[c].last);
    end
  end

  assign is_open = !current_gone && (current.count != '0);
  assign after_gap = candidate_after_gap[forward_q[0]];
  assign reaches_past = candidate_reaches_past[forward_q[0]];
  assign grown_full = candidate_grown_full[forward_q[0]];
  assign current_full = candidate_full[forward_q[0]];
  assign current_dead = candidate_dead[forward_q[0]];

  // Update the entry and decide the push
  entry_t fresh;
  entry_t grown;
  result_t result;
  key_owner_t p3_owner;
  logic merged;

  assign p3_owner = '{pair: p3_q.pair, beam: p3_q.beam};
  assign merged = p3_q.valid && !p3_q.scan && p3_q.stored && is_open
      && !(after_gap || current_full || current_dead);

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
    result.repair = p3_q.repair;
    result.slot = p3_q.slot;
    result.stored = p3_q.stored;
    result.key = p3_q.key;
    result.entry = is_open ? current : '0;
    result.push_entry =
        closed(p3_owner, current.first, current.last, current.count, current.detail);
    result.error = p3_q.valid && read_error;
    result.uncorrectable = read_lost;

    if (p3_q.scan) begin
      if (is_open && (current_full || current_dead || p3_q.force_close) && queue_room_i) begin
        result.push  = 1'b1;
        result.entry = '0;
      end
    end else if (!p3_q.stored) begin
      result.push = p3_q.valid;
      result.push_entry = closed(p3_owner, fresh.first, fresh.last, fresh.count, fresh.detail);
    end else if (is_open && (after_gap || current_full || current_dead)) begin
      result.push  = 1'b1;
      result.entry = fresh;
    end else if (is_open) begin
      result.entry = grown;
      if (grown_full) begin
        result.push = 1'b1;
        result.push_entry = closed(p3_owner, grown.first, grown.last, grown.count, grown.detail);
        result.entry = '0;
      end
    end else begin
      result.entry = fresh;
      if (p3_q.fresh_full) begin
        result.push = 1'b1;
        result.push_entry = closed(p3_owner, fresh.first, fresh.last, fresh.count, fresh.detail);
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
      w4_q <= '{valid: w3_q.valid, key: w3_q.key};
    end
  end

  for (genvar w = 0; w < 2; w++) begin : gen_encode
    nsp_secded_72_64_enc u_enc (
        .data_i(init_busy ? '0 : w_q.entry[w*WordW+:WordW]),
        .code_o(ram_write_code[w])
    );
  end

  assign push_valid_o = w_q.valid && w_q.push;
  assign push_entry_o = w_q.push_entry;
  assign lost_valid_o = push_valid_o && !push_ready_i;
  assign lost_count_o = w_q.push_entry.count;

  // Keep LOG_CLOSE busy until every forced close has reached the queue
  assign forced_in_flight = s1_q.force_close || s2_q.force_close || s3_q.force_close
      || scan_forced_q || ((repair_valid_q & repair_force_q) != '0)
      || p1_q.force_close || p2_q.force_close || p3_q.force_close;
  assign close_busy_o = close_all_q || forced_in_flight || close_retry_q;
  assign visit_blocked = p3_q.valid && p3_q.scan && p3_q.force_close && is_open && !queue_room_i;

  // Report a word error with the store's table and the key
  always_comb begin
    error_detail_o = '0;
    error_detail_o[RamDetailTableLsb+:2] = RamTableLog;
    error_detail_o[LogKeyW-1:0] = w_q.key;
  end

  assign error_key_o = w_q.key;
  assign error_valid_o = w_q.valid && w_q.error;
  assign error_uncorrectable_o = w_q.uncorrectable;
  assign error_scrub_o = w_q.scan;

  // Pipeline checks
  `NSP_ASSERT(KeyFitsDetail, LogKeyW <= RamDetailAddrW)
  `NSP_ASSERT(EventsOnlyWhenReady, event_take |-> init_done && !init_busy)
  `NSP_ASSERT(VisitOnlyOnFreePort, repair_pop || scrub_issue |-> !in_q.valid)
  `NSP_ASSERT(OneVisitSource, !(repair_pop && scrub_issue))
  `NSP_ASSERT(KeyInRange, read_op.valid && read_op.stored |-> 32'(read_op.key) < StoreDepth)
  `NSP_ASSERT(ScanKeyInRange, 32'(scan_q) < StoreDepth)
  `NSP_ASSERT(ForwardOneSource, $onehot0(forward_q))
  `NSP_ASSERT(ForwardFromLastUpdate, forward_q[0] |-> w_q.key == p3_q.key && w_q.stored)
  `NSP_ASSERT(ForwardFromWrite, forward_q[1] |-> w2_q.key == p3_q.key && w2_q.valid)
  `NSP_ASSERT(ForwardFromOlderWrite, forward_q[2] |-> w3_q.key == p3_q.key && w3_q.valid)
  `NSP_ASSERT(ForwardFromOldestWrite, forward_q[3] |-> w4_q.key == p3_q.key && w4_q.valid)
  `NSP_ASSERT(VisitPushHasRoom, push_valid_o && w_q.scan |-> push_ready_i)
  `NSP_ASSERT(NoOperationDuringInit, init_busy |-> !w_q.valid && !in_q.valid && !s1_q.valid)
  `NSP_ASSERT(LostOnlyFromEvents, lost_valid_o |-> !w_q.scan)
  `NSP_ASSERT(ForcedOnlyFromVisits, read_op.force_close |-> read_op.scan)
  `NSP_ASSERT(RepairSlotBusy, repair_done |-> repair_valid_q[w_q.slot] && repair_sent_q[w_q.slot])
  `NSP_ASSERT(CloseNeverMeetsWrite,
              scan_close |-> !(w_q.valid && w_q.stored && w_q.key == s3_q.key))
  `NSP_ASSERT(PushedKeyHasNoOperation, scan_close |-> !scan_conflict)
  `NSP_ASSERT(CloseSetNeverMeetsWrite,
              close_set_q |-> !(w_q.valid && w_q.stored && w_q.key == close_key_q))

  // An event joins only an entry whose last grain lies within 2^30 grains after the event, and
  // the scan closes or drops every aged entry that it reads
  `NSP_ASSERT(MergeNearEvent, merged |-> current.last - p3_q.grain_before <= GrainW'(1 << 30))
  `NSP_ASSERT(ScanClosesAged, copy_open && copy_aged && !scan_conflict |-> scan_close)
  `NSP_ASSERT_KNOWN(PushValidKnown, push_valid_o)
  `NSP_ASSERT_KNOWN(ScanPushValidKnown, scan_push_valid_o)
  `NSP_ASSERT_KNOWN(ReadyKnown, ready_o)

  // The scan reads one key in every cycle once the store is initialized, so it comes back to every
  // key within StoreDepth cycles. A dead or forced entry that it finds clean and untouched is
  // pushed in the next cycle while the queue has room.
  `NSP_ASSERT(ScanEveryCycle, init_done |=> s1_q.valid)
  `NSP_ASSERT(ScanSteps, init_done && $past(init_done) && !$past(close_all_i) && !$past
                         (close_restart) |-> scan_q == ($past(scan_last) ? '0 : $past(scan_q)
                         + 1'b1))

endmodule
