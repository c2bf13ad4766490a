// Beam fault reactions

`include "nsp_assert.svh"

module nsp_ctrl_fault
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Record initialization
    input  logic init_i,
    output logic init_done_o,

    // Limits and frame
    input logic  [LimitW-1:0] stall_grains_i,
    input logic  [LimitW-1:0] quar_grains_i,
    input logic  [LimitW-1:0] err_limit_i,
    input span_e              span_i,
    input logic               frame_tick_i,

    // Span reports, and beam lookups of which the grain is not used here
    input span_report_t report_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input beam_query_t  query_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host commands
    input beam_command_t command_i,

    // Error events, of which the detail is not used here
    input  logic         event_valid_i,
    output logic         event_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  error_event_t event_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beam flags
    input logic [MaxBeams-1:0] enabled_i,
    input logic [MaxBeams-1:0] quarantined_i,

    // Actions
    output logic             quarantine_valid_o,
    output logic [BeamW-1:0] quarantine_beam_o,
    output logic             rejoin_valid_o,
    output logic [BeamW-1:0] rejoin_beam_o,

    // Requests still on their way to the beam flags
    output logic busy_o,

    // Stall events for the log
    output logic                          stall_valid_o,
    output error_event_t                  stall_event_o,
    output logic         [EventSpanW-1:0] stall_span_o
);

  localparam int unsigned LimitMax = (1 << LimitW) - 1;

  typedef enum logic [2:0] {
    RequestNone,
    RequestInit,
    RequestSpan,
    RequestCount,
    RequestImmediate,
    RequestQuarantine,
    RequestRelease
  } request_e;

  typedef struct packed {
    logic [LimitW-1:0] stall;
    logic [LimitW-1:0] remain;
    logic [LimitW-1:0] errors;
  } record_t;

  typedef struct packed {
    request_e          kind;
    logic [BeamW-1:0]  beam;
    logic [GrainW-1:0] grain;
    logic              missing;
    logic              complete;
    logic              served;
  } request_t;

  typedef struct packed {
    logic             valid;
    logic [BeamW-1:0] beam;
    record_t          record;
  } write_t;

  // Record initialization walk
  logic init_busy;
  logic init_done;
  logic [BeamW-1:0] init_index;

  nsp_init_walk #(
      .AddrW(BeamW)
  ) u_init_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .last_i(BeamW'(MaxBeams - 1)),
      .busy_o(init_busy),
      .done_o(init_done),
      .addr_o(init_index)
  );

  assign init_done_o = init_done;

  // Hold a host command until the pipeline takes it
  beam_command_t command_q;
  logic command_take;
  logic report_take;
  logic event_take;
  logic event_counted;
  logic event_immediate;

  assign report_take = report_i.valid && !init_busy;
  assign command_take = command_q.valid && !init_busy && !report_i.valid;
  assign event_ready_o = !init_busy && !report_i.valid && !command_q.valid;
  assign event_take = event_valid_i && event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_q <= '0;
    end else if (command_i.valid) begin
      command_q <= command_i;
    end else if (command_take) begin
      command_q.valid <= 1'b0;
    end
  end

  // Only beam-tagged read errors count toward the limit. Errors of the control unit's own RAMs
  // carry beam 0 and are not the beam's.
  assign event_counted = event_i.unit != UnitCtrl
      && (event_i.kind == ErrUncorrectable || event_i.kind == ErrReadResponse);
  assign event_immediate = event_i.kind == ErrWriteResponse || event_i.kind == ErrRegion;

  // Note the state that each beam's latest lookup saw. Ingest reports a span before it looks the
  // beam up for the next span, so at a report this is the state of the span reported.
  logic [MaxBeams-1:0] looked_quarantined_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      looked_quarantined_q <= '0;
    end else if (query_i.valid) begin
      looked_quarantined_q[query_i.beam] <= quarantined_i[query_i.beam];
    end
  end

  // Pick one request a cycle
  request_t request;

  always_comb begin
    request = '0;
    request.kind = RequestNone;
    if (init_busy) begin
      request.kind = RequestInit;
      request.beam = init_index;
    end else if (report_take) begin
      request.kind = RequestSpan;
      request.beam = report_i.beam;
      request.grain = report_i.grain;
      request.missing = report_i.missing;
      request.complete = report_i.complete;
      request.served = looked_quarantined_q[report_i.beam];
    end else if (command_take) begin
      request.kind = (command_q.command == BeamCommandRelease) ? RequestRelease :
          (command_q.command == BeamCommandQuarantine) ? RequestQuarantine : RequestNone;
      request.beam = command_q.beam;
    end else if (event_take && (event_counted || event_immediate)) begin
      request.kind  = event_counted ? RequestCount : RequestImmediate;
      request.beam  = event_i.beam;
      request.grain = event_i.grain;
    end
  end

  // Register the frame tick, whose input arrives late, before it clears the counted flags
  logic frame_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_tick_q <= 1'b0;
    end else begin
      frame_tick_q <= frame_tick_i;
    end
  end

  // Register the limits that the decision compares against
  logic [LimitW-1:0] span_grains;
  logic [LimitW-1:0] stall_threshold_q;
  logic stall_enabled_q;
  logic [LimitW-1:0] quar_grains_q;
  logic [LimitW-1:0] err_limit_q;

  always_comb begin
    unique case (span_i)
      Span16:  span_grains = LimitW'(2);
      Span32:  span_grains = LimitW'(4);
      default: span_grains = LimitW'(1);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_threshold_q <= '0;
      stall_enabled_q <= 1'b0;
      quar_grains_q <= '0;
      err_limit_q <= '0;
    end else begin
      stall_threshold_q <= (stall_grains_i > span_grains) ? stall_grains_i - span_grains : '0;
      stall_enabled_q <= stall_grains_i != '0;
      quar_grains_q <= quar_grains_i;
      err_limit_q <= err_limit_i;
    end
  end

  // Read the record
  request_t s1_q;
  request_t s2_q;
  record_t  ram_record;
  record_t  s2_record_q;
  write_t   s3_q;
  write_t   s4_q;
  write_t   s5_q;

  nsp_ram_1r1w #(
      .Width($bits(record_t)),
      .Depth(MaxBeams)
  ) u_record_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(s3_q.valid),
      .write_addr_i(s3_q.beam),
      .write_data_i(s3_q.record),
      .read_i(request.kind != RequestNone),
      .read_addr_i(request.beam),
      .read_data_o(ram_record)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s2_record_q <= '0;
    end else begin
      s1_q <= request;
      s2_q <= s1_q;
      if (s1_q.kind != RequestNone) begin
        s2_record_q <= ram_record;
      end
    end
  end

  // Match the beam against the three requests ahead a stage early, so that the decision stage
  // starts its record select at flops. The request in the decision stage writes the record one
  // cycle later, and the two writes ahead of it move on by one stage.
  logic forward_s3_q;
  logic forward_s4_q;
  logic forward_s5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_s3_q <= 1'b0;
      forward_s4_q <= 1'b0;
      forward_s5_q <= 1'b0;
    end else begin
      forward_s3_q <= (s2_q.kind != RequestNone) && (s2_q.beam == s1_q.beam);
      forward_s4_q <= s3_q.valid && (s3_q.beam == s1_q.beam);
      forward_s5_q <= s4_q.valid && (s4_q.beam == s1_q.beam);
    end
  end

  // Keep a flag per beam that says its record's error count belongs to the current frame. A count
  // of the decision stage sets its beam's flag, and the registered frame tick clears every other
  // flag, so a count never applies beyond the frame in which it was made. Read the flag for the
  // request a stage early, with the update of the decision stage, and drop it in the decision
  // stage when the registered tick is still to clear it.
  logic [MaxBeams-1:0] counted_q;
  logic counted_s2_q;
  logic count_set;
  logic counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
      counted_s2_q <= 1'b0;
    end else begin
      if (frame_tick_q) begin
        counted_q <= '0;
      end
      if (count_set) begin
        counted_q[s2_q.beam] <= 1'b1;
      end
      counted_s2_q <= (counted_q[s1_q.beam] && !frame_tick_q)
          || (count_set && s2_q.beam == s1_q.beam);
    end
  end

  assign counted = counted_s2_q && !frame_tick_q;

  // Forward the records written by the three requests ahead, which the RAM read missed
  record_t current;
  logic quarantine_ahead;
  logic rejoin_ahead;
  logic is_searching;
  logic is_quarantined;

  always_comb begin
    current = s2_record_q;
    if (forward_s5_q) current = s5_q.record;
    if (forward_s4_q) current = s4_q.record;
    if (forward_s3_q) current = s3_q.record;
  end

  // The flags take the action of the request ahead only at the end of this cycle
  assign quarantine_ahead = quarantine_valid_o && forward_s3_q;
  assign rejoin_ahead = rejoin_valid_o && forward_s3_q;
  assign is_quarantined = enabled_i[s2_q.beam]
      && ((quarantined_i[s2_q.beam] && !rejoin_ahead) || quarantine_ahead);
  assign is_searching = enabled_i[s2_q.beam] && !is_quarantined;

  // Decide
  record_t next;
  logic do_quarantine;
  logic do_rejoin;
  logic do_stall;
  logic [LimitW:0] remain_left;
  logic [LimitW:0] stall_sum;
  logic [LimitW-1:0] error_base;
  logic [GrainW-1:0] stall_first;

  assign remain_left = {1'b0, current.remain} - {1'b0, span_grains};
  assign stall_sum   = {1'b0, current.stall} + {1'b0, span_grains};
  assign error_base  = counted ? current.errors : '0;
  assign count_set   = s2_q.kind == RequestCount;
  assign stall_first = s2_q.grain - GrainW'(current.stall);

  always_comb begin
    next = current;
    do_quarantine = 1'b0;
    do_rejoin = 1'b0;
    do_stall = 1'b0;
    unique case (s2_q.kind)
      RequestInit: begin
        next = '0;
      end

      RequestSpan: begin
        if (is_quarantined && !s2_q.served) begin
          next.stall = '0;
        end else if (is_quarantined) begin
          next.stall  = '0;
          next.remain = remain_left[LimitW] ? '0 : remain_left[LimitW-1:0];
          do_rejoin   = (remain_left[LimitW] || remain_left == '0) && s2_q.complete;
        end else if (is_searching && s2_q.missing) begin
          next.stall = stall_sum[LimitW] ? LimitW'(LimitMax) : stall_sum[LimitW-1:0];
          do_stall   = stall_enabled_q && current.stall >= stall_threshold_q;
        end else begin
          next.stall = '0;
        end
      end

      RequestCount: begin
        next.errors = error_base;
        if (is_searching) begin
          next.errors   = (error_base == LimitW'(LimitMax)) ? error_base : error_base + 1'b1;
          do_quarantine = error_base >= err_limit_q;
        end
      end

      RequestImmediate, RequestQuarantine: begin
        do_quarantine = is_searching;
      end

      RequestRelease: begin
        do_rejoin = is_quarantined;
      end

      default: ;
    endcase

    if (do_stall) begin
      do_quarantine = 1'b1;
    end
    if (do_quarantine) begin
      next.stall  = '0;
      next.remain = quar_grains_q;
      next.errors = '0;
    end
    if (do_rejoin) begin
      next.remain = '0;
    end
  end

  // Write the record and issue the actions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
      quarantine_valid_o <= 1'b0;
      quarantine_beam_o <= '0;
      rejoin_valid_o <= 1'b0;
      rejoin_beam_o <= '0;
      stall_valid_o <= 1'b0;
      stall_event_o <= '0;
      stall_span_o <= '0;
    end else begin
      s3_q <= '{valid: s2_q.kind != RequestNone, beam: s2_q.beam, record: next};
      s4_q <= s3_q;
      s5_q <= s4_q;
      quarantine_valid_o <= do_quarantine;
      quarantine_beam_o <= s2_q.beam;
      rejoin_valid_o <= do_rejoin;
      rejoin_beam_o <= s2_q.beam;
      stall_valid_o <= do_stall;
      if (do_stall) begin
        stall_event_o <= '{
            kind: ErrStall,
            unit: UnitCtrl,
            beam: s2_q.beam,
            grain: stall_first,
            detail: DetailW'(stall_sum[LimitW-1:0])
        };
        stall_span_o <= EventSpanW'(stall_sum[LimitW-1:0] - 1'b1);
      end
    end
  end

  // Report requests whose actions have not reached the beam flags yet
  assign busy_o = (s1_q.kind != RequestNone) || (s2_q.kind != RequestNone)
      || quarantine_valid_o || rejoin_valid_o;

  // Pipeline invariants
  `NSP_ASSERT(OneActionPerBeam, !(quarantine_valid_o && rejoin_valid_o))
  `NSP_ASSERT(StallQuarantines, stall_valid_o |-> quarantine_valid_o)
  `NSP_ASSERT(NoEventDuringSpan, report_i.valid |-> !event_ready_o)
  `NSP_ASSERT(CommandHeld, command_q.valid && !command_take && !command_i.valid |=> command_q.valid)
  `NSP_ASSERT_KNOWN(QuarantineKnown, quarantine_valid_o)
  `NSP_ASSERT_KNOWN(RejoinKnown, rejoin_valid_o)
  `NSP_ASSERT(ForwardFromWrite, forward_s3_q == (s3_q.valid && s3_q.beam == s2_q.beam))
  `NSP_ASSERT(ForwardFromOlderWrite, forward_s4_q == (s4_q.valid && s4_q.beam == s2_q.beam))
  `NSP_ASSERT(ForwardFromOldestWrite, forward_s5_q == (s5_q.valid && s5_q.beam == s2_q.beam))
  `NSP_ASSERT(QuarantineFromWrite,
              quarantine_valid_o |-> s3_q.valid && quarantine_beam_o == s3_q.beam)
  `NSP_ASSERT(RejoinFromWrite, rejoin_valid_o |-> s3_q.valid && rejoin_beam_o == s3_q.beam)
  `NSP_ASSERT(FrameTicksApart, frame_tick_i |=> !frame_tick_i)

  // A count applies only in the frame in which it was made
  `NSP_ASSERT(CountedReadEarly, s2_q.kind != RequestNone |-> counted_s2_q == counted_q[s2_q.beam])
  `NSP_ASSERT(FrameClearsCounts, frame_tick_q |=> $countones(counted_q) <= 1)
  `NSP_ASSERT(FrameStartsCountsAtZero, frame_tick_q |-> error_base == '0)

endmodule
