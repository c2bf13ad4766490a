// Candidate and trigger counters

`include "nsp_assert.svh"

module nsp_cand_counters
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_cand_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Clearing during initialization
    input logic             clear_i,
    input logic [BeamW-1:0] clear_beam_i,

    // Per-beam increments
    input  logic             candidate_valid_i,
    output logic             candidate_ready_o,
    input  logic [BeamW-1:0] candidate_beam_i,
    input  logic             trigger_valid_i,
    output logic             trigger_ready_o,
    input  logic [BeamW-1:0] trigger_beam_i,
    input  logic             holdoff_valid_i,
    output logic             holdoff_room_o,
    input  logic [BeamW-1:0] holdoff_beam_i,

    // Global increments
    input logic [1:0] cand_overflow_i,
    input logic       trigger_overflow_i,

    // Counter window
    input  counter_read_t                counter_read_i,
    output logic          [CounterW-1:0] counter_data_o
);

  logic [CounterW-1:0] candidates_data;
  logic [CounterW-1:0] triggers_data;
  logic [CounterW-1:0] holdoff_data;
  logic [CounterW-1:0] cand_overflow_q;
  logic [CounterW-1:0] trigger_overflow_q;
  logic [1:0] cand_overflow_step_q;
  logic trigger_overflow_step_q;
  logic read_valid_q;
  logic [CounterIndexW-1:0] read_index_q;
  logic [CounterW-1:0] selected;
  logic [CounterW-1:0] counter_data_q;
  logic holdoff_ready;

  nsp_cand_counter u_candidates (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .clear_beam_i(clear_beam_i),
      .update_valid_i(candidate_valid_i),
      .update_ready_o(candidate_ready_o),
      .update_room_o(),
      .update_beam_i(candidate_beam_i),
      .read_i(counter_read_i.valid),
      .read_beam_i(counter_read_i.beam),
      .read_data_o(candidates_data)
  );

  nsp_cand_counter u_triggers (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .clear_beam_i(clear_beam_i),
      .update_valid_i(trigger_valid_i),
      .update_ready_o(trigger_ready_o),
      .update_room_o(),
      .update_beam_i(trigger_beam_i),
      .read_i(counter_read_i.valid),
      .read_beam_i(counter_read_i.beam),
      .read_data_o(triggers_data)
  );

  nsp_cand_counter #(
      .Reserve(HoldoffReserve)
  ) u_holdoff (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .clear_beam_i(clear_beam_i),
      .update_valid_i(holdoff_valid_i),
      .update_ready_o(holdoff_ready),
      .update_room_o(holdoff_room_o),
      .update_beam_i(holdoff_beam_i),
      .read_i(counter_read_i.valid),
      .read_beam_i(counter_read_i.beam),
      .read_data_o(holdoff_data)
  );

  // Count global losses
  // Register each increment before its add, because the trigger hold-off logic in front of it
  // leaves too little of the cycle for a 32-bit add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_overflow_step_q <= '0;
      trigger_overflow_step_q <= 1'b0;
      cand_overflow_q <= '0;
      trigger_overflow_q <= '0;
    end else begin
      cand_overflow_step_q <= cand_overflow_i;
      trigger_overflow_step_q <= trigger_overflow_i;
      cand_overflow_q <= cand_overflow_q + CounterW'(cand_overflow_step_q);
      trigger_overflow_q <= trigger_overflow_q + CounterW'(trigger_overflow_step_q);
    end
  end

  // Select the counter a cycle after the select, answer a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_index_q   <= '0;
      counter_data_q <= '0;
    end else begin
      read_valid_q   <= counter_read_i.valid;
      read_index_q   <= counter_read_i.index;
      counter_data_q <= read_valid_q ? selected : '0;
    end
  end

  always_comb begin
    unique case (read_index_q)
      CountCandidates: selected = candidates_data;
      CountTriggers: selected = triggers_data;
      CountTriggerHoldoff: selected = holdoff_data;
      CountCandOverflow: selected = cand_overflow_q;
      CountTriggerOverflow: selected = trigger_overflow_q;
      default: selected = '0;
    endcase
  end

  assign counter_data_o = counter_data_q;

  `NSP_ASSERT(HoldoffNotLost, holdoff_valid_i |-> holdoff_ready)
  `NSP_ASSERT(CandidateNotLost, candidate_valid_i |-> candidate_ready_o)
  `NSP_ASSERT(TriggerNotLost, trigger_valid_i |-> trigger_ready_o)
  `NSP_ASSERT_KNOWN(DataKnown, counter_data_o)

endmodule
