// Ingest error event merge

`include "nsp_assert.svh"

module nsp_ingest_events
  import nsp_pkg::*;
#(
    parameter int unsigned Sources = 4,
    parameter int unsigned Depth   = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Event pulses with their further grains, lower index first
    input logic         [Sources-1:0]                 event_valid_i,
    input error_event_t [Sources-1:0]                 event_i,
    input logic         [Sources-1:0][EventSpanW-1:0] event_span_i,

    // Events to the control unit
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o,

    // Events that found no room
    output logic [31:0] error_lost_o,

    // No event held or queued
    output logic empty_o
);

  typedef struct packed {
    error_event_t          event_data;
    logic [EventSpanW-1:0] span;
  } spanned_event_t;

  localparam int unsigned QueueLevelW = $clog2(Depth + 1);

  logic [Sources-1:0] held_q;
  spanned_event_t [Sources-1:0] held_event_q;
  logic [Sources-1:0] take;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  logic [QueueLevelW-1:0] queue_level;
  logic [QueueLevelW-1:0] queue_level_next;
  spanned_event_t chosen;
  spanned_event_t queue_out;
  logic [$clog2(Sources+1)-1:0] lost_now;
  logic [31:0] lost_inverse_q;
  logic [31:0] lost_next;

  // Move one held event a cycle into the queue
  always_comb begin
    take   = '0;
    chosen = '0;
    if (queue_ready) begin
      for (int source = Sources - 1; source >= 0; source--) begin
        if (held_q[source]) begin
          take = '0;
          take[source] = 1'b1;
          chosen = held_event_q[source];
        end
      end
    end
  end

  nsp_fifo_sync #(
      .Width($bits(spanned_event_t)),
      .Depth(Depth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(|take),
      .in_ready_o(queue_ready),
      .in_data_i(chosen),
      .out_valid_o(queue_valid),
      .out_ready_i(error_ready_i),
      .out_data_o(queue_out),
      .level_o(queue_level)
  );

  assign error_o = queue_out.event_data;
  assign empty_o = (held_q == '0) && !queue_valid;
  assign error_span_o = queue_out.span;

  // Register the port's valid from the queue's next level, because the queue's own valid flop
  // enables its output register. Only the port reads this copy.
  assign queue_pop = queue_valid && error_ready_i;
  assign queue_level_next = queue_level + QueueLevelW'(|take) - QueueLevelW'(queue_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_o <= 1'b0;
    end else begin
      error_valid_o <= queue_level_next != '0;
    end
  end

  // Hold one event per source and count those that arrive to a full holder
  always_comb begin
    lost_now = '0;
    for (int source = 0; source < Sources; source++) begin
      if (event_valid_i[source] && held_q[source] && !take[source]) begin
        lost_now = lost_now + 1'b1;
      end
    end
  end

  // Saturate the lost count. The increment reads an inverted copy, so that the port's flops drive
  // nothing else and synthesis cannot merge the two.
  assign lost_next = (lost_inverse_q != '0) ? ~lost_inverse_q + 32'(lost_now) : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      error_lost_o <= '0;
      lost_inverse_q <= '1;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (event_valid_i[source] && (!held_q[source] || take[source])) begin
          held_q[source] <= 1'b1;
        end else if (take[source]) begin
          held_q[source] <= 1'b0;
        end
      end
      error_lost_o   <= lost_next;
      lost_inverse_q <= ~lost_next;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int source = 0; source < Sources; source++) begin
      if (event_valid_i[source] && (!held_q[source] || take[source])) begin
        held_event_q[source] <= '{event_data: event_i[source], span: event_span_i[source]};
      end
    end
  end

  `NSP_ASSERT(OneTake, $onehot0(take))
  `NSP_ASSERT(ValidOfQueue, error_valid_o == queue_valid)
  `NSP_ASSERT(LostCopy, lost_inverse_q == ~error_lost_o)
  `NSP_ASSERT(ErrorHeldUntilReady, error_valid_o && !error_ready_i |=> error_valid_o && $stable
                                   (error_o))
  `NSP_ASSERT_KNOWN(ErrorValidKnown, error_valid_o)

endmodule
