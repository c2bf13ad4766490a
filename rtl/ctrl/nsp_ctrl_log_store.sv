// Open error log entries

`include "nsp_assert.svh"

module nsp_ctrl_log_store
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings and progress
    input logic [LimitW-1:0] span_max_i,
    input logic [GrainW-1:0] retire_grain_i,

    // One event a cycle
    input logic                          event_valid_i,
    input error_event_t                  event_i,
    input logic         [EventSpanW-1:0] event_span_i,

    // Closed entries to the queue
    output logic       push_valid_o,
    input  logic       push_ready_i,
    output log_entry_t push_entry_o,

    // Events lost with an entry that found the queue full
    output logic        lost_valid_o,
    output logic [15:0] lost_count_o
);

  localparam int unsigned Entries = LogOpenEntries;
  localparam int unsigned IndexW = $clog2(Entries);

  typedef struct packed {
    error_kind_e      kind;
    unit_e            unit;
    logic [BeamW-1:0] beam;
  } key_t;

  typedef struct packed {
    key_t               key;
    logic [GrainW-1:0]  first;
    logic [GrainW-1:0]  last;
    logic [GrainW-1:0]  limit;
    logic [15:0]        count;
    logic [DetailW-1:0] detail;
  } entry_t;

  typedef struct packed {
    logic               valid;
    key_t               key;
    logic [GrainW-1:0]  grain;
    logic [GrainW-1:0]  grain_end;
    logic [GrainW-1:0]  limit;
    logic [DetailW-1:0] detail;
  } incoming_t;

  logic [Entries-1:0] open_q;
  entry_t entry_q[Entries];
  logic [GrainW-1:0] span_last_q;

  // Keep LOG_SPAN_MAX minus one, at least zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_last_q <= '0;
    end else begin
      span_last_q <= (span_max_i == '0) ? '0 : GrainW'(span_max_i - 1'b1);
    end
  end

  // Match the event against every open entry
  incoming_t s1_d;
  incoming_t s2_q;
  logic [Entries-1:0] match;
  logic [Entries-1:0] match_q;
  logic [Entries-1:0] target_mask;
  logic [Entries-1:0] scan_close_mask;
  logic s2_leaves_open;
  logic [IndexW-1:0] target;
  logic s2_writes;

  always_comb begin
    s1_d.valid = event_valid_i;
    s1_d.key = '{kind: event_i.kind, unit: event_i.unit, beam: event_i.beam};
    s1_d.grain = event_i.grain;
    s1_d.grain_end = event_i.grain + GrainW'(event_span_i);
    s1_d.limit = event_i.grain + span_last_q;
    s1_d.detail = event_i.detail;
  end

  // The entry that stage 2 writes in this cycle decides the match of the next event of its key
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      match[i] = open_q[i] && (entry_q[i].key == s1_d.key);
    end
    match = match & ~scan_close_mask;
    if (s2_writes) begin
      match = match & ~target_mask;
      if (s2_leaves_open && s2_q.key == s1_d.key) begin
        match = target_mask;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      match_q <= '0;
    end else begin
      s2_q <= s1_d;
      match_q <= event_valid_i ? match : '0;
    end
  end

  // Find the matched entry, else a free one, else the one at the scan position
  logic hit;
  logic any_free;
  logic [IndexW-1:0] hit_index;
  logic [IndexW-1:0] free_index;
  logic [IndexW-1:0] scan_q;
  entry_t found;

  always_comb begin
    hit_index  = '0;
    free_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (match_q[i]) hit_index = IndexW'(i);
      if (!open_q[i]) free_index = IndexW'(i);
    end
  end

  assign hit = match_q != '0;
  assign any_free = open_q != '1;

  // Select the matched entry with the one-hot match, which is shorter than a decoded index
  always_comb begin
    found = '0;
    for (int i = 0; i < Entries; i++) begin
      found = found | (match_q[i] ? entry_q[i] : '0);
    end
  end

  assign target = hit ? hit_index : (any_free ? free_index : scan_q);

  always_comb begin
    target_mask = '0;
    target_mask[target] = 1'b1;
  end

  // Compare the event with the found entry
  logic [GrainW-1:0] ahead;
  logic [GrainW-1:0] end_ahead;
  logic [GrainW-1:0] end_past_limit;
  logic [GrainW-1:0] last_past_limit;
  logic after_gap;
  logic reaches_past;
  logic span_full;
  entry_t fresh;
  entry_t grown;

  assign ahead = s2_q.grain - found.last;
  assign end_ahead = s2_q.grain_end - found.last;
  assign end_past_limit = s2_q.grain_end - found.limit;
  assign last_past_limit = found.last - found.limit;

  // Differences are taken modulo 2^32 and read as signed
  assign after_gap = !ahead[GrainW-1] && (ahead > GrainW'(1));
  assign reaches_past = !end_ahead[GrainW-1] && (end_ahead != '0);
  assign span_full = reaches_past ? !end_past_limit[GrainW-1] : !last_past_limit[GrainW-1];

  always_comb begin
    fresh = '{
        key: s2_q.key,
        first: s2_q.grain,
        last: s2_q.grain_end,
        limit: s2_q.limit,
        count: 16'd1,
        detail: s2_q.detail
    };
    grown = found;
    grown.last = reaches_past ? s2_q.grain_end : found.last;
    grown.count = (found.count == 16'(LogCountMax)) ? found.count : found.count + 1'b1;
  end

  // Decide what stage 2 writes and pushes
  logic s2_push;
  log_entry_t s2_push_entry;
  entry_t s2_entry;

  // The span limit stays behind in the store
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic log_entry_t closed(entry_t entry);
    log_entry_t out;
    out.kind   = entry.key.kind;
    out.unit   = entry.key.unit;
    out.beam   = entry.key.beam;
    out.first  = entry.first;
    out.last   = entry.last;
    out.count  = entry.count;
    out.detail = entry.detail;
    return out;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    s2_push = 1'b0;
    s2_push_entry = closed(found);
    s2_entry = fresh;
    s2_leaves_open = 1'b1;
    if (hit && after_gap) begin
      s2_push = 1'b1;
    end else if (hit) begin
      s2_entry = grown;
      if (span_full) begin
        s2_push = 1'b1;
        s2_push_entry = closed(grown);
        s2_leaves_open = 1'b0;
      end
    end else if (!any_free) begin
      s2_push = 1'b1;
      s2_push_entry = closed(entry_q[scan_q]);
    end
  end

  assign s2_writes = s2_q.valid;

  // Close entries whose grains the search has passed by two, or whose span is full
  entry_t scanned;
  logic [GrainW-1:0] retire_ahead;
  logic [GrainW-1:0] scan_past_limit;
  logic scan_due;
  logic scan_close;

  assign scanned = entry_q[scan_q];
  assign retire_ahead = retire_grain_i - scanned.last;
  assign scan_past_limit = scanned.last - scanned.limit;
  assign scan_due = open_q[scan_q]
      && ((!retire_ahead[GrainW-1] && retire_ahead > GrainW'(1)) || !scan_past_limit[GrainW-1]);
  assign scan_close = scan_due && !(s2_writes && (s2_push || target == scan_q)) && push_ready_i;

  always_comb begin
    scan_close_mask = '0;
    scan_close_mask[scan_q] = scan_close;
  end

  // Push one entry a cycle. Stage 2 goes first and loses its entry to a full queue, while the
  // scan waits for room.
  always_comb begin
    push_valid_o = 1'b0;
    push_entry_o = '0;
    if (s2_writes && s2_push) begin
      push_valid_o = 1'b1;
      push_entry_o = s2_push_entry;
    end else if (scan_close) begin
      push_valid_o = 1'b1;
      push_entry_o = closed(scanned);
    end
  end

  assign lost_valid_o = push_valid_o && !push_ready_i;
  assign lost_count_o = push_entry_o.count;

  // Update the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
      if (scan_close) begin
        open_q[scan_q] <= 1'b0;
      end
      if (s2_writes) begin
        open_q[target] <= s2_leaves_open;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_writes) begin
      entry_q[target] <= s2_entry;
    end
  end

  // Store invariants
  `NSP_ASSERT(MatchOneHot, $onehot0(match_q))
  `NSP_ASSERT(ScanNotTarget, scan_close && s2_writes |-> target != scan_q)
  `NSP_ASSERT(LostOnlyFromEvents, lost_valid_o |-> s2_writes && s2_push)
  `NSP_ASSERT_KNOWN(PushValidKnown, push_valid_o)

endmodule
