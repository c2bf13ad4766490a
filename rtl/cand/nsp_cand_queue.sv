// Candidate queue and overflow accounting

`include "nsp_assert.svh"

module nsp_cand_queue
  import nsp_pkg::*;
  import nsp_cand_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic faulted_i,

    // Candidates from the cluster unit
    input  logic       cand_valid_i,
    output logic       cand_ready_o,
    input  candidate_t cand_i,

    // Lost counts handed back by the ring writer
    input logic             returned_valid_i,
    input logic [LostW-1:0] returned_lost_i,

    // Entries to the ring writer
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output cand_entry_t out_o,

    // Dropped candidates
    output logic              drop_o,
    output logic [ BeamW-1:0] drop_beam_o,
    output logic [GrainW-1:0] drop_grain_o
);

  localparam int unsigned CandW = $bits(candidate_t);
  localparam int unsigned FillW = $clog2(Depth + 1);

  logic push_valid;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  candidate_t fifo_out;
  logic [FillW-1:0] fifo_level;
  logic [LostW-1:0] pending_q;
  logic [LostW-1:0] returned_q;
  logic [LostW:0] pending_sum;
  logic [LostW:0] pending_sum_drop;
  logic [LostW:0] returned_drop;
  logic [LostW-1:0] pending_kept;
  logic [LostW-1:0] pending_taken;
  logic pending_nonzero;
  logic take_overflow;

  // Accept every candidate once initialized
  assign cand_ready_o = enable_i;
  assign push_valid = cand_valid_i && enable_i && !faulted_i;
  assign drop_o = cand_valid_i && enable_i && (faulted_i || !fifo_in_ready);
  assign drop_beam_o = cand_i.beam;
  assign drop_grain_o = cand_i.sample_time[SampleTimeW-1:GrainLsb];

  nsp_fifo_sync #(
      .Width(CandW),
      .Depth(Depth)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(push_valid),
      .in_ready_o(fifo_in_ready),
      .in_data_i(cand_i),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o(fifo_out),
      .level_o(fifo_level)
  );

  // Put the overflow descriptor ahead of the next candidate
  assign pending_nonzero = pending_q != '0;
  assign take_overflow = pending_nonzero && out_ready_i;
  assign fifo_out_ready = out_ready_i && !pending_nonzero;
  assign out_valid_o = pending_nonzero || fifo_out_valid;

  always_comb begin
    out_o = '0;
    if (pending_nonzero) begin
      out_o.overflow = 1'b1;
      out_o.lost = pending_q;
    end else begin
      out_o.candidate = fifo_out;
    end
  end

  // Register returned counts
  // A count comes back only while the ring is set up again, and the ring takes no entry until the
  // cycle after that ends, so the added cycle never lets an entry pass an uncounted loss.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
    end else begin
      returned_q <= returned_valid_i ? returned_lost_i : '0;
    end
  end

  // Add drops and returned counts, saturating
  // Form every sum ahead and choose with the drop and the take last. A drop follows the candidate
  // input and a take follows the ring's ready, which depends on a memory response, so both arrive
  // late in the cycle.
  assign pending_sum = {1'b0, pending_q} + {1'b0, returned_q};
  assign pending_sum_drop = {1'b0, pending_q} + {1'b0, returned_q} + (LostW + 1)'(1);
  assign returned_drop = {1'b0, returned_q} + (LostW + 1)'(1);

  always_comb begin
    if (drop_o) begin
      pending_kept  = pending_sum_drop[LostW] ? '1 : pending_sum_drop[LostW-1:0];
      pending_taken = returned_drop[LostW] ? '1 : returned_drop[LostW-1:0];
    end else begin
      pending_kept  = pending_sum[LostW] ? '1 : pending_sum[LostW-1:0];
      pending_taken = returned_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= take_overflow ? pending_taken : pending_kept;
    end
  end

  `NSP_ASSERT(DropCountedOnce, drop_o |-> !(push_valid && fifo_in_ready))
  `NSP_ASSERT(CandidateNeverLost, cand_valid_i && cand_ready_o |-> drop_o || fifo_in_ready)
  `NSP_ASSERT(OutHeld, out_valid_o && !out_ready_i |=> out_valid_o)
  `NSP_ASSERT(ReturnedBeforeTake, returned_q != '0 |-> !out_ready_i)
  `NSP_ASSERT(LevelBound, 32'(fifo_level) <= Depth)
  `NSP_ASSERT_KNOWN(ReadyKnown, cand_ready_o)
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)


  // Send an overflow descriptor
  `NSP_COVER(CoverOverflowDescriptor, take_overflow)

endmodule
