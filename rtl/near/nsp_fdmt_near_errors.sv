// Near engine error events

`include "nsp_assert.svh"

module nsp_fdmt_near_errors
  import nsp_pkg::*;
  import nsp_fdmt_near_pkg::*;
#(
    parameter int unsigned ScrubRams  = 2,
    parameter int unsigned ScrubAddrW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Rows that can be in flight next cycle, a new issue included
    input  logic [3:0] rows_next_i,
    output logic       issue_room_o,

    // Zeroed windows of a result pair
    input logic                        result_valid_i,
    input logic                        result_pair_i,
    input logic         [PairRows-1:0] result_error_i,
    input error_kind_e  [PairRows-1:0] result_kind_i,
    input item_header_t                result_header_i,

    // Corrected words read for a row
    input logic         window_valid_i,
    input logic         window_corrected_i,
    input item_header_t window_header_i,

    // Scrub finds, one RAM at a time
    input  logic [ScrubRams-1:0]                 scrub_error_i,
    input  logic [ScrubRams-1:0]                 scrub_uncorrectable_i,
    input  logic [ScrubRams-1:0][ScrubAddrW-1:0] scrub_addr_i,
    output logic                                 scrub_room_o,

    // Error events
    output logic         error_valid_o,
    input  logic         error_ready_i,
    output error_event_t error_o
);

  localparam int unsigned ErrorDepth = 16;
  localparam int unsigned ErrorLevelW = $clog2(ErrorDepth + 1);
  localparam int unsigned CorrectedDepth = 8;
  localparam int unsigned CorrectedLevelW = $clog2(CorrectedDepth + 1);
  localparam int unsigned ScrubDepth = 4;
  localparam int unsigned ScrubLevelW = $clog2(ScrubDepth + 1);
  localparam int unsigned RamW = (ScrubRams > 1) ? $clog2(ScrubRams) : 1;

  typedef struct packed {
    logic [PairRows-1:0]         mask;
    error_event_t [PairRows-1:0] event_data;
  } error_pair_t;

  typedef enum logic [1:0] {
    SourceResult,
    SourceCorrected,
    SourceScrub
  } source_e;

  typedef struct packed {
    logic                  uncorrectable;
    logic [RamW-1:0]       ram;
    logic [ScrubAddrW-1:0] addr;
  } scrub_find_t;

  // Zeroed windows, one event for each
  error_pair_t error_pair;
  error_pair_t error_head;
  logic error_room;
  logic error_head_valid;
  logic error_pop;
  logic error_second_q;
  logic [PairRows-1:0] error_mask;
  logic [ErrorLevelW-1:0] error_level;
  logic error_push;

  assign error_mask = result_error_i & {result_pair_i, 1'b1};
  assign error_push = result_valid_i && error_mask != '0;

  always_comb begin
    error_pair = '0;
    for (int unsigned row = 0; row < PairRows; row++) begin
      error_pair.event_data[row] = '{
          kind: result_kind_i[row],
          unit: UnitNear,
          beam: result_header_i.beam,
          grain: result_header_i.grain,
          detail: '0
      };
    end

    // Pack the events to the low slot first
    error_pair.mask = (error_mask == 2'b10) ? 2'b01 : error_mask;
    if (error_mask == 2'b10) begin
      error_pair.event_data[0] = error_pair.event_data[1];
    end
  end

  nsp_fifo_sync #(
      .Width($bits(error_pair_t)),
      .Depth(ErrorDepth)
  ) u_error_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(error_push),
      .in_ready_o(error_room),
      .in_data_i(error_pair),
      .out_valid_o(error_head_valid),
      .out_ready_i(error_pop),
      .out_data_o(error_head),
      .level_o(error_level)
  );

  // Corrected history and pointer words, one event per row that read any
  error_event_t corrected_event;
  error_event_t corrected_head;
  logic corrected_room;
  logic corrected_head_valid;
  logic corrected_pop;
  logic [CorrectedLevelW-1:0] corrected_level;
  logic corrected_push;

  assign corrected_push = window_valid_i && window_corrected_i;

  assign corrected_event = '{
          kind: ErrCorrectable,
          unit: UnitNear,
          beam: window_header_i.beam,
          grain: window_header_i.grain,
          detail: '0
      };

  nsp_fifo_sync #(
      .Width($bits(error_event_t)),
      .Depth(CorrectedDepth)
  ) u_corrected_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(corrected_push),
      .in_ready_o(corrected_room),
      .in_data_i(corrected_event),
      .out_valid_o(corrected_head_valid),
      .out_ready_i(corrected_pop),
      .out_data_o(corrected_head),
      .level_o(corrected_level)
  );

  // Issue a row only while both queues can take the reports of every row in flight. The check is
  // registered for the next cycle and counts this cycle's pushes but not its pops.
  logic issue_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_room_q <= 1'b0;
    end else begin
      issue_room_q <= 32'(error_level) + 32'(error_push) + 32'(rows_next_i) < ErrorDepth
          && 32'(corrected_level) + 32'(corrected_push) + 32'(rows_next_i) < CorrectedDepth;
    end
  end

  assign issue_room_o = issue_room_q;

  // Scrub finds. The walk keeps one scrub in flight and waits for an empty queue.
  scrub_find_t scrub_find;
  scrub_find_t scrub_head;
  logic scrub_head_valid;
  logic scrub_pop;
  logic [ScrubLevelW-1:0] scrub_level;

  always_comb begin
    scrub_find = '0;
    for (int unsigned ram = 0; ram < ScrubRams; ram++) begin
      if (scrub_error_i[ram]) begin
        scrub_find.uncorrectable = scrub_uncorrectable_i[ram];
        scrub_find.ram = RamW'(ram);
        scrub_find.addr = scrub_addr_i[ram];
      end
    end
  end

  nsp_fifo_sync #(
      .Width($bits(scrub_find_t)),
      .Depth(ScrubDepth)
  ) u_scrub_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(|scrub_error_i),
      .in_ready_o(),
      .in_data_i(scrub_find),
      .out_valid_o(scrub_head_valid),
      .out_ready_i(scrub_pop),
      .out_data_o(scrub_head),
      .level_o(scrub_level)
  );

  assign scrub_room_o = scrub_level == '0;

  // Send zeroed windows first, then corrected words, then scrub finds
  error_event_t scrub_event;

  assign scrub_event = scrub_find_event(
      scrub_head.uncorrectable, UnitNear, DetailW'(scrub_head.ram), GrainW'(scrub_head.addr)
  );

  // Keep an offered event until the port's skid buffer takes it
  logic event_valid;
  logic event_ready;
  error_event_t event_data;
  source_e source;
  source_e held_source_q;
  logic held_q;

  always_comb begin
    if (held_q) begin
      source = held_source_q;
    end else if (error_head_valid) begin
      source = SourceResult;
    end else if (corrected_head_valid) begin
      source = SourceCorrected;
    end else begin
      source = SourceScrub;
    end
  end

  always_comb begin
    unique case (source)
      SourceResult: begin
        event_valid = error_head_valid;
        event_data  = error_head.event_data[error_second_q];
      end
      SourceCorrected: begin
        event_valid = corrected_head_valid;
        event_data  = corrected_head;
      end
      default: begin
        event_valid = scrub_head_valid;
        event_data  = scrub_event;
      end
    endcase
  end

  assign error_pop = source == SourceResult && error_head_valid && event_ready
      && (error_second_q || !error_head.mask[1]);
  assign corrected_pop = source == SourceCorrected && corrected_head_valid && event_ready;
  assign scrub_pop = source == SourceScrub && scrub_head_valid && event_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_second_q <= 1'b0;
      held_q <= 1'b0;
      held_source_q <= SourceResult;
    end else begin
      held_q <= event_valid && !event_ready;
      held_source_q <= source;
      if (source == SourceResult && error_head_valid && event_ready) begin
        error_second_q <= !error_second_q && error_head.mask[1];
      end
    end
  end

  // Send events from registers, because the source select fans out to every bit of the port
  logic skid_valid;

  nsp_skid_buffer #(
      .Width($bits(error_event_t))
  ) u_error_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (event_valid),
      .in_ready_o (event_ready),
      .in_data_i  (event_data),
      .out_valid_o(skid_valid),
      .out_ready_i(error_ready_i),
      .out_data_o (error_o)
  );

  // Drive error_valid_o from a copy of the skid buffer's output flag, because that flag also
  // enables every bit of its output register. The skid register is full exactly when the buffer
  // is not ready, and a free output takes its entry or the offered event.
  logic error_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
    end else if (!error_valid_q || error_ready_i) begin
      error_valid_q <= !event_ready || event_valid;
    end
  end

  assign error_valid_o = error_valid_q;

  `NSP_ASSERT(ErrorHasRoom, result_valid_i && error_mask != '0 |-> error_room)
  `NSP_ASSERT(CorrectedHasRoom, window_valid_i && window_corrected_i |-> corrected_room)
  `NSP_ASSERT(OneScrubFind, $onehot0(scrub_error_i))
  `NSP_ASSERT(ScrubFindFits, |scrub_error_i |-> 32'(scrub_level) < ScrubDepth)
  `NSP_ASSERT(EventHeld, event_valid && !event_ready |=> event_valid && $stable(event_data))
  `NSP_ASSERT(ErrorValidMatchesSkid, error_valid_o == skid_valid)

endmodule
