// Coalescing error log

`include "nsp_assert.svh"

module nsp_ctrl_log
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
#(
    parameter int unsigned NumRams = 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [GrainW-1:0] grain_i,

    // Store initialization and patrol scrub
    input  logic          init_i,
    output logic          init_done_o,
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o,

    // Settings and progress
    input logic [LimitW-1:0] span_max_i,
    input logic [       3:0] far_delay_log2_i,
    input logic [GrainW-1:0] retire_grain_i,

    // Host command to close every open entry
    input  logic close_all_i,
    output logic close_busy_o,

    // Running counts of the events that ingest's holders and nsp_cand's queues dropped
    input logic [31:0] event_lost_i,
    input logic [31:0] cand_event_lost_i,

    // Unit error events, taken in the cycle they are valid
    output logic                          ready_o,
    input  logic                          error_valid_i,
    input  error_event_t                  error_i,
    input  logic         [EventSpanW-1:0] error_span_i,

    // Errors of the control unit's own RAMs
    input logic [NumRams-1:0]              ram_error_valid_i,
    input logic [NumRams-1:0]              ram_error_uncorrectable_i,
    input logic [NumRams-1:0]              ram_error_scrub_i,
    input logic [NumRams-1:0][DetailW-1:0] ram_error_detail_i,
    input logic [NumRams-1:0][ GrainW-1:0] ram_error_addr_i,

    // Stall events
    input logic                          stall_valid_i,
    input error_event_t                  stall_event_i,
    input logic         [EventSpanW-1:0] stall_span_i,

    // Host side
    output logic                       head_valid_o,
    output log_entry_t                 head_o,
    output logic       [LogLevelW-1:0] level_o,
    input  logic                       pop_i,
    output logic       [         31:0] overflow_count_o,
    input  logic                       overflow_clear_i,
    output logic                       overflow_o
);

  localparam int unsigned StoreSource = NumRams;
  localparam int unsigned CopySource = NumRams + 1;
  localparam int unsigned StallSource = NumRams + 2;
  localparam int unsigned NumHeld = NumRams + 3;

  // Fields of nsp_mem's event detail
  localparam int unsigned MemClientLsb = 12;
  localparam int unsigned MemLevelLsb = 14;
  localparam int unsigned GrainShift = $clog2(GrainSamples);

  typedef struct packed {
    error_event_t          event_data;
    logic [EventSpanW-1:0] span;
  } held_t;

  logic [NumHeld-1:0] held_q;
  held_t held_data_q[NumHeld];
  logic [NumHeld-1:0] arrive;
  held_t arrive_data[NumHeld];
  logic [NumHeld-1:0] drain;
  logic [NumHeld-1:0] held_drop;
  logic any_held;
  logic event_valid;
  held_t event_data;
  logic store_ready;
  logic store_error_valid;
  logic store_error_uncorrectable;
  logic store_error_scrub;
  logic [DetailW-1:0] store_error_detail;
  logic [LogKeyW-1:0] store_error_key;
  logic copy_error_valid;
  logic copy_error_uncorrectable;
  logic [LogKeyW-1:0] copy_error_key;

  // Form the kind of a RAM error
  function automatic error_kind_e ram_kind(logic scrub, logic uncorrectable);
    if (scrub) begin
      return uncorrectable ? ErrScrubUncorrectable : ErrScrubCorrectable;
    end
    return uncorrectable ? ErrUncorrectable : ErrCorrectable;
  endfunction

  // Form an event of one of the control unit's RAMs. A scrub find carries the word address in the
  // grain field and the RAM number in the detail, like the scrub finds of the other units.
  function automatic held_t ram_event(logic scrub, logic uncorrectable, logic [DetailW-1:0] detail,
                                      logic [GrainW-1:0] addr, logic [DetailW-1:0] ram,
                                      logic [GrainW-1:0] grain);
    held_t held;
    held.span = '0;
    if (scrub) begin
      held.event_data = scrub_find_event(uncorrectable, UnitCtrl, ram, addr);
    end else begin
      held.event_data = '{
          kind: uncorrectable ? ErrUncorrectable : ErrCorrectable,
          unit: UnitCtrl,
          beam: '0,
          grain: grain,
          detail: detail
      };
    end
    return held;
  endfunction

  // Form the internal events
  always_comb begin
    for (int i = 0; i < NumRams; i++) begin
      arrive[i] = ram_error_valid_i[i];
      arrive_data[i] = ram_event(
        ram_error_scrub_i[i],
        ram_error_uncorrectable_i[i],
        ram_error_detail_i[i],
        ram_error_addr_i[i],
        DetailW'(i),
        grain_i
      );
    end
    arrive[StoreSource] = store_error_valid;
    arrive_data[StoreSource] = ram_event(
      store_error_scrub,
      store_error_uncorrectable,
      store_error_detail,
      GrainW'(store_error_key),
      DetailW'(StoreSource),
      grain_i
    );
    arrive[CopySource] = copy_error_valid;
    arrive_data[CopySource] = ram_event(1'b1, copy_error_uncorrectable, '0, GrainW'(copy_error_key),
                                        DetailW'(CopySource), grain_i);
    arrive[StallSource] = stall_valid_i;
    arrive_data[StallSource] = '{event_data: stall_event_i, span: stall_span_i};
  end

  // Widen the span of a far-engine read error in nsp_mem to the largest lag of the far stages,
  // D x 2^level input samples, because the far stages store merged rows as history
  logic [NumLevels-1:0][EventSpanW-1:0] far_span_q;
  logic far_read;
  logic boxcar_read;
  logic read_error;
  logic [LevelW-1:0] event_level;
  logic [EventSpanW-1:0] unit_span;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_span_q <= '0;
    end else begin
      for (int level = 0; level < NumLevels; level++) begin
        far_span_q[level] <= EventSpanW'((32'd1 << (32'(far_delay_log2_i) + level)) >> GrainShift);
      end
    end
  end

  assign event_level = error_i.detail[MemLevelLsb+:LevelW];
  assign read_error = error_i.unit == UnitMem
      && (error_i.kind == ErrUncorrectable || error_i.kind == ErrReadResponse);
  assign far_read = read_error && error_i.detail[MemClientLsb+:2] == ClientFar
      && 32'(event_level) < NumLevels;

  // Give a boxcar read error the largest span. A prefix ring entry at the widest lag feeds the
  // row's noise estimate, whose exponential average keeps a skipped update in every later item,
  // and the detail does not say which lag the beat held.
  assign boxcar_read = read_error && error_i.detail[MemClientLsb+:2] == ClientBoxcar;
  assign unit_span = far_read ? far_span_q[event_level] : boxcar_read ? '1 : error_span_i;

  // Pick the lowest held internal event, else the unit event
  assign any_held = |held_q;

  always_comb begin
    drain = '0;
    event_data = '{event_data: error_i, span: unit_span};
    for (int i = NumHeld - 1; i >= 0; i--) begin
      if (held_q[i]) begin
        drain = '0;
        drain[i] = store_ready;
        event_data = held_data_q[i];
      end
    end
  end

  // Hold one event per internal source until the store takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int i = 0; i < NumHeld; i++) begin
        if (arrive[i] && (!held_q[i] || drain[i])) begin
          held_q[i] <= 1'b1;
        end else if (drain[i]) begin
          held_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumHeld; i++) begin
      if (arrive[i] && (!held_q[i] || drain[i])) begin
        held_data_q[i] <= arrive_data[i];
      end
    end
  end

  assign held_drop = arrive & held_q & ~drain;
  assign ready_o = !any_held && store_ready;
  assign event_valid = any_held || error_valid_i;

  // Coalesce
  logic push_valid;
  logic push_ready;
  log_entry_t push_entry;
  logic scan_push_valid;
  log_entry_t scan_push_entry;
  logic lost_valid;
  logic [15:0] lost_count;
  logic scan_lost_valid;
  logic queue_room;

  nsp_ctrl_log_store u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(init_done_o),
      .span_max_i(span_max_i),
      .retire_grain_i(retire_grain_i),
      .close_all_i(close_all_i),
      .close_busy_o(close_busy_o),
      .ready_o(store_ready),
      .event_valid_i(event_valid),
      .event_i(event_data.event_data),
      .event_span_i(event_data.span),
      .queue_room_i(queue_room),
      .push_valid_o(push_valid),
      .push_ready_i(push_ready),
      .push_entry_o(push_entry),
      .scan_push_valid_o(scan_push_valid),
      .scan_push_entry_o(scan_push_entry),
      .lost_valid_o(lost_valid),
      .lost_count_o(lost_count),
      .scan_lost_valid_o(scan_lost_valid),
      .scrub_req_i(scrub_req_i),
      .scrub_answer_o(scrub_answer_o),
      .error_valid_o(store_error_valid),
      .error_uncorrectable_o(store_error_uncorrectable),
      .error_scrub_o(store_error_scrub),
      .error_detail_o(store_error_detail),
      .error_key_o(store_error_key),
      .copy_error_valid_o(copy_error_valid),
      .copy_error_uncorrectable_o(copy_error_uncorrectable),
      .copy_error_key_o(copy_error_key)
  );

  // Leave room for the pushes of the next four cycles, from the events and from the scan
  assign queue_room = 32'(level_o) + 4 <= LogDepth;

  nsp_ctrl_log_queue u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .first_valid_i(scan_push_valid),
      .first_i(scan_push_entry),
      .second_valid_i(push_valid),
      .second_ready_o(push_ready),
      .second_i(push_entry),
      .head_valid_o(head_valid_o),
      .head_o(head_o),
      .pop_i(pop_i),
      .level_o(level_o)
  );

  // Take the new drops of ingest's and nsp_cand's running counts
  logic [31:0] event_lost_q;
  logic [31:0] event_lost_new_q;
  logic [31:0] cand_event_lost_q;
  logic [ 1:0] cand_event_lost_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_lost_q <= '0;
      event_lost_new_q <= '0;
      cand_event_lost_q <= '0;
      cand_event_lost_new_q <= '0;
    end else begin
      event_lost_q <= event_lost_i;
      event_lost_new_q <= event_lost_i - event_lost_q;
      cand_event_lost_q <= cand_event_lost_i;
      cand_event_lost_new_q <= 2'(cand_event_lost_i - cand_event_lost_q);
    end
  end

  // Count lost events: entries that found the queue full, aged entries that the scan dropped,
  // internal events lost in a held slot and events that ingest's holders and nsp_cand's queues
  // dropped
  localparam int unsigned DropW = 18;

  logic [DropW-1:0] drops;
  logic [DropW-1:0] drops_q;
  logic [31:0] overflow_q;

  // Add the count of an event's lost entry last, because its push decision ends late
  always_comb begin
    drops = scan_lost_valid ? DropW'(scan_push_entry.count) : '0;
    for (int i = 0; i < NumHeld; i++) begin
      drops = drops + DropW'(held_drop[i]);
    end
    drops = drops + DropW'(event_lost_new_q);
    drops = drops + DropW'(cand_event_lost_new_q);
    drops = drops + (lost_valid ? DropW'(lost_count) : '0);
  end

  // Register the drops before the counter. The push decision ends late in the cycle and leaves
  // no time for the 32-bit saturating add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q <= '0;
    end else begin
      drops_q <= drops;
    end
  end

  // Add the drops, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if (overflow_clear_i) begin
      overflow_q <= 32'(drops_q);
    end else if (drops_q != '0) begin
      overflow_q <= (overflow_q > ~32'(drops_q)) ? '1 : overflow_q + 32'(drops_q);
    end
  end

  assign overflow_count_o = overflow_q;
  assign overflow_o = drops_q != '0;

  // Queue checks
  `NSP_ASSERT(OneDrainAtATime, $onehot0(drain))
  `NSP_ASSERT(NoUnitEventWhileHeld, any_held |-> !error_valid_i)
  `NSP_ASSERT(DrainOnlyIntoStore, drain != '0 |-> store_ready)
  `NSP_ASSERT(IngestDropsFewPerCycle, event_lost_new_q < 32'd16)
  `NSP_ASSERT(CandDropsFewPerCycle, cand_event_lost_i - cand_event_lost_q < 32'd4)


  // Fill the log queue
  `NSP_COVER(CoverLogQueueFull, !queue_room)

endmodule
