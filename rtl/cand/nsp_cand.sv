// Candidate writer

`include "nsp_assert.svh"

module nsp_cand
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_cand_pkg::*;
#(
    parameter int unsigned CandDepth = 16,
    parameter int unsigned TriggerDepth = 8,
    parameter int unsigned InflightDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization
    input  logic init_i,
    output logic init_done_o,

    // Configuration of every epoch
    input config_t [NumEpochs-1:0] config_i,

    // Candidates, and trigger and progress events, from the cluster unit
    input  logic           cand_valid_i,
    output logic           cand_ready_o,
    input  candidate_t     cand_i,
    input  logic           trigger_valid_i,
    output logic           trigger_ready_o,
    input  trigger_event_t trigger_i,

    // Memory client
    output logic                mem_req_valid_o,
    input  logic                mem_req_ready_i,
    output mem_request_t        mem_req_o,
    output logic                mem_write_valid_o,
    input  logic                mem_write_ready_i,
    output mem_write_t          mem_write_o,
    input  logic                mem_response_valid_i,
    input  mem_write_response_t mem_response_i,

    // Trigger port
    output logic     trig_valid_o,
    input  logic     trig_ready_i,
    output trigger_t trig_data_o,

    // Host ring control
    input  ring_config_t                  ring_config_i,
    input  logic                          ring_clear_i,
    output logic         [RingIndexW-1:0] ring_write_index_o,
    output logic                          ring_fault_o,
    output logic                          cand_overflow_o,

    // Counter window
    input  counter_read_t                counter_read_i,
    output logic          [CounterW-1:0] counter_data_o,

    // Error events, and the running count of those dropped before the port
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o,
    output logic         [          31:0] error_lost_o
);

  localparam int unsigned NumEventSources = 3;
  localparam int unsigned EventCandOverflow = 0;
  localparam int unsigned EventTriggerOverflow = 1;
  localparam int unsigned EventRing = 2;

  logic clearing_q;
  logic [BeamW-1:0] clear_beam_q;
  logic init_done_q;

  logic queue_valid;
  logic queue_ready;
  cand_entry_t queue_entry;
  logic cand_drop;
  logic [BeamW-1:0] drop_beam;
  logic [GrainW-1:0] drop_grain;
  logic ring_faulted;
  logic retire_valid;
  logic retire_ready;
  logic [BeamW-1:0] retire_beam;
  logic discard_valid;
  logic discard_normal;
  logic [LostW-1:0] discard_lost;
  logic ring_error_valid;
  error_event_t ring_error;

  logic holdoff_room;
  logic holdoff;
  logic [BeamW-1:0] holdoff_beam;
  logic sent_room;
  logic sent;
  logic [BeamW-1:0] sent_beam;
  logic trigger_overflow;
  logic [BeamW-1:0] trigger_lost_beam;
  logic [GrainW-1:0] trigger_lost_grain;

  logic [NumEventSources-1:0] event_valid;
  error_event_t [NumEventSources-1:0] events;
  logic cand_overflow_q;
  logic init_done_next;

  // Clear the per-beam RAMs, one beam a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b0;
      clear_beam_q <= '0;
      init_done_q  <= 1'b0;
    end else if (init_i) begin
      clearing_q   <= 1'b1;
      clear_beam_q <= '0;
      init_done_q  <= 1'b0;
    end else if (clearing_q) begin
      clear_beam_q <= clear_beam_q + 1'b1;
      if (clear_beam_q == BeamW'(MaxBeams - 1)) begin
        clearing_q  <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Give the trigger unit the next initialization state for its registered ready
  assign init_done_next = !init_i
      && (init_done_q || (clearing_q && clear_beam_q == BeamW'(MaxBeams - 1)));

  nsp_cand_queue #(
      .Depth(CandDepth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(init_done_q),
      .faulted_i(ring_faulted),
      .cand_valid_i(cand_valid_i),
      .cand_ready_o(cand_ready_o),
      .cand_i(cand_i),
      .returned_valid_i(discard_valid),
      .returned_lost_i(discard_lost),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_o(queue_entry),
      .drop_o(cand_drop),
      .drop_beam_o(drop_beam),
      .drop_grain_o(drop_grain)
  );

  nsp_cand_ring #(
      .InflightDepth(InflightDepth)
  ) u_ring (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ring_config_i(ring_config_i),
      .clear_i(ring_clear_i),
      .write_index_o(ring_write_index_o),
      .faulted_o(ring_faulted),
      .entry_valid_i(queue_valid),
      .entry_ready_o(queue_ready),
      .entry_i(queue_entry),
      .req_valid_o(mem_req_valid_o),
      .req_ready_i(mem_req_ready_i),
      .req_o(mem_req_o),
      .write_valid_o(mem_write_valid_o),
      .write_ready_i(mem_write_ready_i),
      .write_o(mem_write_o),
      .response_valid_i(mem_response_valid_i),
      .response_i(mem_response_i),
      .retire_valid_o(retire_valid),
      .retire_ready_i(retire_ready),
      .retire_beam_o(retire_beam),
      .discard_valid_o(discard_valid),
      .discard_normal_o(discard_normal),
      .discard_lost_o(discard_lost),
      .error_valid_o(ring_error_valid),
      .error_o(ring_error)
  );

  assign ring_fault_o = ring_faulted;

  nsp_cand_trigger #(
      .Depth(TriggerDepth)
  ) u_trigger (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(init_done_q),
      .enable_next_i(init_done_next),
      .config_i(config_i),
      .clear_i(clearing_q),
      .clear_beam_i(clear_beam_q),
      .event_valid_i(trigger_valid_i),
      .event_ready_o(trigger_ready_o),
      .event_i(trigger_i),
      .trig_valid_o(trig_valid_o),
      .trig_ready_i(trig_ready_i),
      .trig_data_o(trig_data_o),
      .holdoff_room_i(holdoff_room),
      .holdoff_o(holdoff),
      .holdoff_beam_o(holdoff_beam),
      .sent_room_i(sent_room),
      .sent_o(sent),
      .sent_beam_o(sent_beam),
      .overflow_o(trigger_overflow),
      .overflow_beam_o(trigger_lost_beam),
      .overflow_grain_o(trigger_lost_grain)
  );

  nsp_cand_counters u_counters (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clearing_q),
      .clear_beam_i(clear_beam_q),
      .candidate_valid_i(retire_valid),
      .candidate_ready_o(retire_ready),
      .candidate_beam_i(retire_beam),
      .trigger_valid_i(sent),
      .trigger_ready_o(sent_room),
      .trigger_beam_i(sent_beam),
      .holdoff_valid_i(holdoff),
      .holdoff_room_o(holdoff_room),
      .holdoff_beam_i(holdoff_beam),
      .cand_overflow_i(2'(cand_drop) + 2'(discard_normal)),
      .trigger_overflow_i(trigger_overflow),
      .counter_read_i(counter_read_i),
      .counter_data_o(counter_data_o)
  );

  // Report lost candidates and triggers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_overflow_q <= 1'b0;
    end else begin
      cand_overflow_q <= cand_drop || discard_normal || trigger_overflow;
    end
  end

  assign cand_overflow_o = cand_overflow_q;

  always_comb begin
    event_valid = '0;
    events = '0;
    event_valid[EventCandOverflow] = cand_drop;
    events[EventCandOverflow].kind = ErrCandOverflow;
    events[EventCandOverflow].unit = UnitCand;
    events[EventCandOverflow].beam = drop_beam;
    events[EventCandOverflow].grain = drop_grain;
    event_valid[EventTriggerOverflow] = trigger_overflow;
    events[EventTriggerOverflow].kind = ErrTriggerOverflow;
    events[EventTriggerOverflow].unit = UnitCand;
    events[EventTriggerOverflow].beam = trigger_lost_beam;
    events[EventTriggerOverflow].grain = trigger_lost_grain;
    event_valid[EventRing] = ring_error_valid;
    events[EventRing] = ring_error;
  end

  nsp_cand_events #(
      .NumSources(NumEventSources)
  ) u_events (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .event_valid_i(event_valid),
      .event_i(events),
      .error_lost_o(error_lost_o),
      .error_valid_o(error_valid_o),
      .error_ready_i(error_ready_i),
      .error_o(error_o)
  );

  // Every ring or overflow event covers one grain
  assign error_span_o = '0;

  `NSP_ASSERT(NoInputBeforeInit, !init_done_q |-> !cand_ready_o && !trigger_ready_o)
  `NSP_ASSERT(InitDoneStays, init_done_q && !init_i |=> init_done_q)
  `NSP_ASSERT(CandidateAlwaysTaken, init_done_q |-> cand_ready_o)
  `NSP_ASSERT_KNOWN(CandReadyKnown, cand_ready_o)
  `NSP_ASSERT_KNOWN(TriggerReadyKnown, trigger_ready_o)
  `NSP_ASSERT_KNOWN(OverflowKnown, cand_overflow_o)


  // Hold a trigger off
  `NSP_COVER(CoverHoldoff, holdoff)

endmodule
