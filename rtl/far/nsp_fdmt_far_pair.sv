// Far level-2 pair buffer

`include "nsp_assert.svh"

module nsp_fdmt_far_pair
  import nsp_pkg::*;
  import nsp_far_pkg::*;
#(
    parameter int unsigned AheadDepth = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_i,
    output logic                          init_done_o,
    // Item that starts its merges, and its end
    input  logic                          start_i,
    input  logic                          finish_i,
    input  item_header_t                  header_i,
    input  logic         [           3:0] channels_log2_i,
    input  logic         [           3:0] beams_log2_i,
    input  logic         [           3:0] delay_log2_i,
    // Stored rows from the route, with the previous item attached at odd items
    input  logic                          row_valid_i,
    output logic                          row_ready_o,
    input  row_word_t                     row_i,
    output logic                          attach_o,
    output previous_t                     previous_o,
    // Stored rows to the history writer
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    // Error events of the words that rows take
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o
);

  localparam int unsigned AheadLevelW = $clog2(AheadDepth + 1);
  localparam int unsigned RowIndexW = PairAddrW;
  localparam int unsigned RamLatency = 3;

  typedef enum logic [1:0] {
    PairOff,
    PairEven,
    PairOdd
  } pair_mode_e;

  typedef struct packed {
    previous_t            previous;
    logic                 poison;
    logic                 corrected;
    logic [RowIndexW-1:0] row;
  } ahead_t;

  pair_mode_e mode_q;
  logic [BeamW-1:0] beam_q;
  logic [GrainW-1:0] grain_q;
  previous_t current_item;
  logic zero_q;
  logic [PairAddrW-1:0] base_q;
  logic [PairAddrW-1:0] mask_q;
  logic [EventSpanW-1:0] reach_q;
  logic [StageW-1:0] later_q;
  logic [EventSpanW-1:0] span_q;
  logic [RowIndexW-1:0] write_row_q;
  logic [RowIndexW-1:0] read_row_q;
  logic [RamLatency:1] read_valid_q;
  logic [RamLatency:1][RowIndexW-1:0] read_index_q;
  logic [AheadLevelW-1:0] in_flight;
  logic [AheadLevelW-1:0] ahead_level;
  logic ahead_valid;
  logic ahead_pop;
  ahead_t ahead_in;
  ahead_t ahead_head;
  logic ram_req;
  logic ram_write;
  logic [PairAddrW-1:0] ram_addr;
  logic ram_gnt;
  logic ram_rvalid;
  previous_t ram_rdata;
  logic ram_rpoison;
  logic ram_error;
  logic ram_uncorrectable;
  logic [PairAddrW-1:0] unused_error_addr;
  logic read_issue;
  logic row_take;
  logic event_room;
  logic event_needed;

  // Set up each item at the start of its merges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= PairOff;
    end else if (start_i) begin
      if (header_i.level != LevelW'(PairLevel)) begin
        mode_q <= PairOff;
      end else if (header_i.grain[0]) begin
        mode_q <= PairOdd;
      end else begin
        mode_q <= PairEven;
      end
    end else if (finish_i) begin
      mode_q <= PairOff;
    end
  end

  // Give each beam an equal share of the words, and read the previous item as zero when it lies
  // before the prime start. Grains wrap at 2^32, so a difference of 2^31 or more puts the item
  // before the prime start.
  logic [GrainW-1:0] since_prime;
  assign since_prime = header_i.grain - header_i.prime_start;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      beam_q  <= header_i.beam;
      grain_q <= header_i.grain;
      zero_q  <= since_prime[GrainW-1] || since_prime == '0;
      base_q  <= PairAddrW'(header_i.beam) << (PairAddrW - 32'(beams_log2_i));
      mask_q  <= (PairAddrW'(1) << (PairAddrW - 32'(beams_log2_i))) - 1'b1;
      reach_q <= reach_span(LevelW'(PairLevel), delay_log2_i) - 1'b1;
      later_q <= StageW'(channels_log2_i) - StageW'(NearStages);
    end
  end

  // Span a lost word from the odd item that reads it. The word holds the item before, and the
  // row can be a stage-6 row, which every far stage follows.
  always_ff @(posedge clk_i) begin
    span_q <= derived_span(LevelW'(PairLevel), reach_q, later_q);
  end

  // Count the stored rows of the item, which the odd item reads back in the same order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_row_q <= '0;
      read_row_q  <= '0;
    end else if (start_i) begin
      write_row_q <= '0;
      read_row_q  <= '0;
    end else begin
      if (row_take && mode_q == PairEven) begin
        write_row_q <= write_row_q + 1'b1;
      end
      if (read_issue) begin
        read_row_q <= read_row_q + 1'b1;
      end
    end
  end

  // Read ahead of the odd item's rows while the queue has room for every read in flight
  assign in_flight = AheadLevelW'(read_valid_q[1]) + AheadLevelW'(read_valid_q[2])
      + AheadLevelW'(read_valid_q[3]);
  assign read_issue = mode_q == PairOdd && ram_gnt
      && 32'(in_flight) + 32'(ahead_level) < AheadDepth;

  // Keep an even item's own samples and count
  assign current_item.count = row_i.count;
  assign current_item.sample = row_i.sample[PairSamples-1:0];

  assign ram_write = mode_q == PairEven;
  assign ram_req = ram_write ? row_valid_i : read_issue;
  assign ram_addr = base_q | ((ram_write ? write_row_q : read_row_q) & mask_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[RamLatency-1:1], read_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    read_index_q <= {read_index_q[RamLatency-1:1], read_row_q};
  end

  nsp_ecc_ram #(
      .DataW($bits(previous_t)),
      .Depth(PairDepth)
  ) u_ram (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_i               (init_i),
      .init_done_o          (init_done_o),
      .req_i                (ram_req),
      .write_i              (ram_write),
      .addr_i               (ram_addr),
      .wdata_i              (current_item),
      .gnt_o                (ram_gnt),
      .rvalid_o             (ram_rvalid),
      .rdata_o              (ram_rdata),
      .rpoison_o            (ram_rpoison),
      .scrub_req_i          (1'b0),
      .scrub_addr_i         ('0),
      .scrub_gnt_o          (),
      .error_valid_o        (ram_error),
      .error_uncorrectable_o(ram_uncorrectable),
      .error_addr_o         (unused_error_addr)
  );

  // Queue the words read ahead with their error marks
  assign ahead_in.previous = ram_rdata;
  assign ahead_in.poison = ram_rpoison;
  assign ahead_in.corrected = ram_error && !ram_uncorrectable;
  assign ahead_in.row = read_index_q[RamLatency];

  nsp_fifo_sync #(
      .Width($bits(ahead_t)),
      .Depth(AheadDepth)
  ) u_ahead (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (start_i),
      .in_valid_i (ram_rvalid),
      .in_ready_o (),
      .in_data_i  (ahead_in),
      .out_valid_o(ahead_valid),
      .out_ready_i(ahead_pop),
      .out_data_o (ahead_head),
      .level_o    (ahead_level)
  );

  // Attach the previous item at odd items, and hold a row whose word needs an event without room
  assign event_needed = ahead_head.poison || ahead_head.corrected;
  assign event_room = !error_valid_o || error_ready_i;
  assign attach_o = mode_q == PairOdd;
  assign previous_o = zero_q || ahead_head.poison ? '0 : ahead_head.previous;

  always_comb begin
    unique case (mode_q)
      PairEven: begin
        out_valid_o = 1'b0;
        row_ready_o = ram_gnt;
      end
      PairOdd: begin
        out_valid_o = row_valid_i && ahead_valid && (event_room || !event_needed);
        row_ready_o = out_ready_i && ahead_valid && (event_room || !event_needed);
      end
      default: begin
        out_valid_o = row_valid_i;
        row_ready_o = out_ready_i;
      end
    endcase
  end

  assign row_take  = row_valid_i && row_ready_o;
  assign ahead_pop = row_take && mode_q == PairOdd;

  // Report a word's error once, when a row takes it. A word before the prime start is never
  // used, so it raises nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_o <= 1'b0;
    end else if (ahead_pop && event_needed && !zero_q) begin
      error_valid_o <= 1'b1;
    end else if (error_ready_i) begin
      error_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ahead_pop && event_needed && !zero_q) begin
      error_o.kind   <= ahead_head.poison ? ErrUncorrectable : ErrCorrectable;
      error_o.unit   <= UnitFar;
      error_o.beam   <= beam_q;
      error_o.grain  <= grain_q;
      error_o.detail <= DetailW'(ahead_head.row);
      error_span_o   <= ahead_head.poison ? span_q : '0;
    end
  end

  `NSP_ASSERT(RowHeld, row_valid_i && !row_ready_o |=> row_valid_i)
  `NSP_ASSERT(EventHeld, error_valid_o && !error_ready_i |=> error_valid_o && $stable(error_o))
  `NSP_ASSERT(AheadNeverOverflows, ram_rvalid |-> 32'(ahead_level) < AheadDepth)
  `NSP_ASSERT(AheadWithinDepth, 32'(in_flight) + 32'(ahead_level) <= AheadDepth)
  `NSP_ASSERT(StartWithoutReads, start_i |-> in_flight == '0)
  `NSP_ASSERT(ReadsInStep, ram_rvalid == read_valid_q[RamLatency])
  `NSP_ASSERT(EvenItemsWriteOnly, ram_req && mode_q == PairEven |-> ram_write)
  `NSP_ASSERT(NoRowsOutsideItems,
              row_valid_i && header_i.level == 2'(PairLevel) |-> mode_q != PairOff)

  // Read-ahead queue empty and full, and words with errors
  `NSP_COVER(CoverAheadEmpty, mode_q == PairOdd && !ahead_valid)
  `NSP_COVER(CoverAheadFull, mode_q == PairOdd && 32'(ahead_level) == AheadDepth)
  `NSP_COVER(CoverPoisonedWord, ahead_pop && ahead_head.poison)

endmodule
