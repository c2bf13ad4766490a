// Far engine error queue

`include "nsp_assert.svh"

module nsp_fdmt_far_errors
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [BeamW-1:0] beam_i,
    input logic [GrainW-1:0] grain_i,
    input logic item_i,
    input logic [EventSpanW-1:0] span_i,
    // Stage buffer reports
    input logic [Buffers-1:0][Banks-1:0] ram_read_i,
    input logic [Buffers-1:0][Banks-1:0] ram_error_i,
    input logic [Buffers-1:0][Banks-1:0] ram_uncorrectable_i,
    input logic [Buffers-1:0][Banks-1:0][BufferAddrW-1:0] ram_error_addr_i,
    output logic hold_o,
    // Scrub finds, one bank at a time
    input logic [Buffers*Banks-1:0] scrub_error_i,
    input logic [Buffers*Banks-1:0] scrub_uncorrectable_i,
    input logic [Buffers*Banks-1:0][BufferAddrW-1:0] scrub_error_addr_i,
    output logic scrub_room_o,
    // Error events
    output logic error_valid_o,
    input logic error_ready_i,
    output error_event_t error_o,
    output logic [EventSpanW-1:0] error_span_o
);

  localparam int unsigned ErrorDepth = 8;
  localparam int unsigned ErrorLevelW = $clog2(ErrorDepth + 1);
  localparam int unsigned ErrorsInFlight = 5;
  localparam int unsigned ScrubDepth = 4;
  localparam int unsigned RamIndexW = $clog2(Buffers * Banks);

  typedef struct packed {
    logic                   uncorrectable;
    logic [RamIndexW-1:0]   ram;
    logic [BufferAddrW-1:0] addr;
  } scrub_find_t;

  // The merge holds its reads while the queue could not take the errors of every read in flight,
  // so no detection is lost when the event port stalls.
  typedef struct packed {
    logic [Banks-1:0]                  valid;
    logic [Banks-1:0]                  uncorrectable;
    logic [Banks-1:0][BufferAddrW-1:0] addr;
    logic [BeamW-1:0]                  beam;
    logic [GrainW-1:0]                 grain;
    logic [EventSpanW-1:0]             span;
    logic                              scrub;
    logic [RamIndexW-1:0]              ram;
  } error_pair_t;

  // The last uncorrectable read of a bank, while no other read of the bank has followed it
  typedef struct packed {
    logic                   valid;
    logic                   item;
    logic                   buffer;
    logic [BufferAddrW-1:0] addr;
  } poisoned_read_t;

  poisoned_read_t [Banks-1:0] poisoned_q;
  logic [Banks-1:0] bank_read;
  logic [Banks-1:0] bank_buffer;
  logic [Banks-1:0] bank_error;
  logic [Banks-1:0] bank_uncorrectable;
  logic [Banks-1:0][BufferAddrW-1:0] bank_addr;
  logic [Banks-1:0] repeated;
  logic [Banks-1:0] reported;

  scrub_find_t scrub_find;
  scrub_find_t scrub_head;
  logic scrub_head_valid;
  logic scrub_take;
  logic [$clog2(ScrubDepth+1)-1:0] scrub_level;
  logic read_push;

  error_pair_t error_pair;
  error_pair_t error_head;
  logic error_push;
  logic error_room;
  logic error_head_valid;
  logic error_pop;
  logic [ErrorLevelW-1:0] error_level;
  logic [Banks-1:0] error_sent_q;
  logic [Banks-1:0] error_left;
  logic error_bank;

  // Queue scrub finds. The walk keeps one scrub in flight and waits for an empty queue.
  always_comb begin
    scrub_find = '0;
    for (int unsigned ram = 0; ram < Buffers * Banks; ram++) begin
      if (scrub_error_i[ram]) begin
        scrub_find.uncorrectable = scrub_uncorrectable_i[ram];
        scrub_find.ram = RamIndexW'(ram);
        scrub_find.addr = scrub_error_addr_i[ram];
      end
    end
  end

  nsp_fifo_sync #(
      .Width($bits(scrub_find_t)),
      .Depth(ScrubDepth)
  ) u_scrub_finds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (|scrub_error_i),
      .in_ready_o (),
      .in_data_i  (scrub_find),
      .out_valid_o(scrub_head_valid),
      .out_ready_i(scrub_take),
      .out_data_o (scrub_head),
      .level_o    (scrub_level)
  );

  assign scrub_room_o = scrub_level == '0;

  // Gather each bank's read from the buffer that the merge reads
  always_comb begin
    bank_read = '0;
    bank_buffer = '0;
    bank_error = '0;
    bank_uncorrectable = '0;
    bank_addr = '0;
    for (int unsigned buffer = 0; buffer < Buffers; buffer++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (ram_read_i[buffer][bank]) begin
          bank_read[bank] = 1'b1;
          bank_buffer[bank] = 1'(buffer);
          bank_error[bank] = ram_error_i[buffer][bank];
          bank_uncorrectable[bank] = ram_uncorrectable_i[buffer][bank];
          bank_addr[bank] = ram_error_addr_i[buffer][bank];
        end
      end
    end
  end

  // Report an uncorrectable word once per run of reads. The rows of one merge read their
  // half's words in address order, so the reads of one word follow each other in its bank, and
  // every later read of a poisoned word would only repeat the event.
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      repeated[bank] = bank_uncorrectable[bank] && poisoned_q[bank].valid
          && poisoned_q[bank].item == item_i && poisoned_q[bank].buffer == bank_buffer[bank]
          && poisoned_q[bank].addr == bank_addr[bank];
    end
  end
  assign reported = bank_error & ~repeated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (bank_read[bank]) begin
          poisoned_q[bank].valid  <= bank_error[bank] && bank_uncorrectable[bank];
          poisoned_q[bank].item   <= item_i;
          poisoned_q[bank].buffer <= bank_buffer[bank];
          poisoned_q[bank].addr   <= bank_addr[bank];
        end
      end
    end
  end

  // Collect both banks of one read, else pass on a scrub find while the queue keeps room for
  // every read in flight
  assign read_push = |reported;
  assign scrub_take = !read_push && scrub_head_valid
      && (32'(error_level) + ErrorsInFlight + 1 <= ErrorDepth);

  always_comb begin
    error_pair = '0;
    if (read_push) begin
      error_pair.beam = beam_i;
      error_pair.grain = grain_i;
      error_pair.span = span_i;
      error_pair.valid = reported;
      error_pair.uncorrectable = bank_uncorrectable;
      error_pair.addr = bank_addr;
    end else begin
      error_pair.grain = grain_i;
      error_pair.scrub = 1'b1;
      error_pair.ram = scrub_head.ram;
      error_pair.valid[0] = 1'b1;
      error_pair.uncorrectable[0] = scrub_head.uncorrectable;
      error_pair.addr[0] = scrub_head.addr;
    end
  end
  assign error_push = read_push || scrub_take;

  nsp_fifo_sync #(
      .Width($bits(error_pair_t)),
      .Depth(ErrorDepth)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (error_push),
      .in_ready_o (error_room),
      .in_data_i  (error_pair),
      .out_valid_o(error_head_valid),
      .out_ready_i(error_pop),
      .out_data_o (error_head),
      .level_o    (error_level)
  );

  assign hold_o = 32'(error_level) + ErrorsInFlight >= ErrorDepth;

  // Send the high bank first, then the low bank
  assign error_left = error_head.valid & ~error_sent_q;
  assign error_bank = !error_left[0];
  assign error_valid_o = error_head_valid;
  assign error_pop = error_valid_o && error_ready_i && error_left == (Banks'(1) << error_bank);

  always_comb begin
    error_o = '0;
    error_span_o = '0;
    error_o.unit = UnitFar;
    error_o.beam = error_head.beam;
    error_o.grain = error_head.grain;
    if (error_head.scrub) begin
      error_o = scrub_find_event(error_head.uncorrectable[0], UnitFar, DetailW'(error_head.ram),
                                 GrainW'(error_head.addr[0]));
    end else begin
      error_o.kind = error_head.uncorrectable[error_bank] ? ErrUncorrectable : ErrCorrectable;
      if (error_head.uncorrectable[error_bank]) begin
        error_span_o = error_head.span;
      end
      error_o.detail = DetailW'(error_head.addr[error_bank]);
      error_o.detail[DetailW-1] = error_bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_sent_q <= '0;
    end else if (error_pop) begin
      error_sent_q <= '0;
    end else if (error_valid_o && error_ready_i) begin
      error_sent_q[error_bank] <= 1'b1;
    end
  end

  `NSP_ASSERT(ErrorHeld, error_valid_o && !error_ready_i |=> error_valid_o && $stable(error_o)
                         && $stable(error_span_o))
  `NSP_ASSERT(OneBufferReadPerBank, !(|(ram_read_i[0] & ram_read_i[1])))
  `NSP_ASSERT(ErrorNeverLost, error_push |-> error_room)
  `NSP_ASSERT(OneBufferRead, !(|ram_error_i[0] && |ram_error_i[1]))
  `NSP_ASSERT(OneScrubFind, $onehot0(scrub_error_i))
  `NSP_ASSERT(ScrubFindFits, |scrub_error_i |-> 32'(scrub_level) < ScrubDepth)

endmodule
