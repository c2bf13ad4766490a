// Ingest output assembly

`include "nsp_assert.svh"

module nsp_ingest_output
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_ingest_pkg::*;
#(
    parameter int unsigned DescDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Output beats before payload
    input  logic        desc_valid_i,
    output logic        desc_ready_o,
    input  descriptor_t desc_i,

    // Sample data in read order
    input  logic             data_valid_i,
    output logic             data_ready_o,
    input  half_data_t [1:0] data_i,

    // Tile stream
    output logic       tile_valid_o,
    input  logic       tile_ready_i,
    output tile_beat_t tile_o,

    // Buffers read out
    output logic               free_valid_o,
    output logic [BufferW-1:0] free_buffer_o,

    // Poisoned samples of each tile, and uncorrectable and corrected payload words
    output logic         count_valid_o,
    input  logic         count_ready_i,
    output count_event_t count_o,
    output logic         event_valid_o,
    output error_event_t event_o,
    output logic         corrected_valid_o,
    output error_event_t corrected_o,

    // Issue pulses, and the epoch and grain of the oldest descriptor not yet taken
    output epoch_pulse_t              issue_o,
    output epoch_pulse_t              pending_o,
    output logic         [GrainW-1:0] pending_grain_o
);

  localparam int unsigned DescLevelW = $clog2(DescDepth + 1);

  logic head_valid;
  descriptor_t head;
  logic head_pop;
  logic desc_push;
  logic [DescLevelW-1:0] desc_level;
  logic [DescLevelW-1:0] desc_level_next;
  logic pending_valid_q;
  logic [EpochW+GrainW-1:0] pending_inverse;
  logic pending_copy_valid;
  logic poisoned;
  logic corrected;
  logic [GrainW-1:0] sample_grain;
  logic sample_beat;
  logic present;
  logic count_free;
  logic count_needed;
  logic [SampleCountW-1:0] poisoned_q;
  logic [SampleCountW-1:0] poisoned_total;
  logic out_ready;
  logic out_push;
  logic out_valid;
  logic tile_valid_q;
  tile_beat_t entry;
  logic issue_load;
  logic [ItemCountW-1:0] issue_pending;
  logic [ItemCountW-1:0] issue_next;
  logic [ItemCountW-1:0] issue_pending_q;

  // Queue descriptors while their payload is read
  nsp_fifo_sync #(
      .Width($bits(descriptor_t)),
      .Depth(DescDepth)
  ) u_descriptors (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(desc_valid_i),
      .in_ready_o(desc_ready_o),
      .in_data_i(desc_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o(head),
      .level_o(desc_level)
  );

  // Keep the oldest descriptor's epoch and grain for the port in a second FIFO with the same
  // pushes and pops. It holds them inverted, so that synthesis cannot merge its flops with the
  // descriptor FIFO's, whose outputs drive the output assembly.
  nsp_fifo_sync #(
      .Width(EpochW + GrainW),
      .Depth(DescDepth)
  ) u_pending (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(desc_valid_i),
      .in_ready_o(),
      .in_data_i(~{desc_i.header.epoch, desc_i.header.grain}),
      .out_valid_o(pending_copy_valid),
      .out_ready_i(head_pop),
      .out_data_o(pending_inverse),
      .level_o()
  );

  // Register the pending flag from the descriptor FIFO's next level, so that the port does not
  // load the FIFO's valid flop
  assign desc_push = desc_valid_i && desc_ready_o;
  assign desc_level_next = desc_level + DescLevelW'(desc_push) - DescLevelW'(head_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= desc_level_next != '0;
    end
  end

  // Join each descriptor with its payload
  assign poisoned = head.needs_data && (|(data_i[0].poison | data_i[1].poison));
  assign corrected = head.needs_data && (|(data_i[0].corrected | data_i[1].corrected));
  assign present = head.needs_data && !poisoned;
  assign sample_grain = head.header.grain + GrainW'(head.sample >> $clog2(GrainSamples));
  assign sample_beat = !head.is_header && !head.silent;
  assign poisoned_total = poisoned_q + SampleCountW'(poisoned);
  assign count_needed = sample_beat && head.tile_end && (poisoned_total != '0);
  assign count_free = !count_valid_o || count_ready_i;
  assign head_pop = head_valid && (out_ready || head.silent) && (!head.needs_data || data_valid_i)
      && (!count_needed || count_free);
  assign data_ready_o = head_pop && head.needs_data;

  always_comb begin
    entry.is_header = head.is_header;
    entry.header = head.header;
    entry.group = head.group;
    entry.sample = head.sample;
    entry.present = present;
    entry.power = head.needs_data ? {data_i[1].data, data_i[0].data} : '0;
    entry.last_group = head.last_group;
    entry.last = head.last;
  end

  assign out_push = head_pop && !head.silent;

  nsp_skid_buffer #(
      .Width($bits(tile_beat_t))
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(out_push),
      .in_ready_o(out_ready),
      .in_data_i(entry),
      .out_valid_o(out_valid),
      .out_ready_i(tile_ready_i),
      .out_data_o(tile_o)
  );

  // Copy the skid buffer's output valid into a flop that only the port reads, because the
  // buffer's flop also enables every data flop. The buffer holds its output while the port stalls
  // and refills it from the skid register or the input.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_valid_q <= 1'b0;
    end else begin
      tile_valid_q <= (out_valid && !tile_ready_i) || !out_ready || out_push;
    end
  end

  assign tile_valid_o = tile_valid_q;

  // Free buffers and count and report poisoned samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_o <= 1'b0;
      count_valid_o <= 1'b0;
      event_valid_o <= 1'b0;
      corrected_valid_o <= 1'b0;
      poisoned_q <= '0;
    end else begin
      free_valid_o <= head_pop && head.free;
      event_valid_o <= head_pop && poisoned;
      corrected_valid_o <= head_pop && corrected;
      count_valid_o <= (count_valid_o && !count_ready_i) || (head_pop && count_needed);
      if (head_pop && sample_beat) begin
        poisoned_q <= head.tile_end ? '0 : poisoned_total;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    free_buffer_o <= head.buffer;
    if (head_pop && count_needed) begin
      count_o.beam   <= head.header.beam;
      count_o.index  <= CountFlaggedReject;
      count_o.amount <= AmountW'(poisoned_total) << $clog2(GroupChannels);
    end
    if (head_pop && poisoned) begin
      event_o.kind   <= ErrUncorrectable;
      event_o.unit   <= UnitIngest;
      event_o.beam   <= head.header.beam;
      event_o.grain  <= sample_grain;
      event_o.detail <= DetailW'({head.group, head.sample});
    end
    if (head_pop && corrected) begin
      corrected_o.kind   <= ErrCorrectable;
      corrected_o.unit   <= UnitIngest;
      corrected_o.beam   <= head.header.beam;
      corrected_o.grain  <= sample_grain;
      corrected_o.detail <= DetailW'({head.group, head.sample});
    end
  end

  // Issue one pulse per work item, the items of each header one a cycle. The pulse is registered
  // from the next count.
  assign issue_load = head_pop && head.is_header;
  assign issue_pending = issue_pending_q - ItemCountW'(issue_pending_q != '0);
  assign issue_next = issue_load ? head.items : issue_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_pending_q <= '0;
      issue_o <= '0;
    end else begin
      issue_pending_q <= issue_next;
      issue_o.valid   <= issue_next != '0;
      if (issue_load) begin
        issue_o.epoch <= head.header.epoch;
      end
    end
  end

  assign pending_o = '{valid: pending_valid_q, epoch: ~pending_inverse[GrainW+:EpochW]};
  assign pending_grain_o = ~pending_inverse[GrainW-1:0];

  `NSP_ASSERT(TileHeldUntilReady, tile_valid_o && !tile_ready_i |=> tile_valid_o && $stable(tile_o))
  `NSP_ASSERT(DataOnlyForDescriptor, data_ready_o |-> data_valid_i)
  `NSP_ASSERT(HeaderNeedsNoData, head_valid && head.is_header |-> !head.needs_data)
  `NSP_ASSERT(HeaderCarriesItems, issue_load |-> head.items != '0)
  `NSP_ASSERT(IssueDoneBeforeNextHeader, issue_load |-> issue_pending == '0)
  `NSP_ASSERT(IssueValidOfCount, issue_o.valid == (issue_pending_q != '0))
  `NSP_ASSERT(TileValidCopy, tile_valid_q == out_valid)
  `NSP_ASSERT(PendingValidCopy, pending_valid_q == head_valid && pending_copy_valid == head_valid)
  `NSP_ASSERT(
      PendingCopy,
      head_valid |-> pending_o.epoch == head.header.epoch && pending_grain_o == head.header.grain)
  `NSP_ASSERT_KNOWN(TileValidKnown, tile_valid_o)
  `NSP_ASSERT_KNOWN(IssueKnown, issue_o.valid)

endmodule
