// Far item buffer

`include "nsp_assert.svh"

module nsp_fdmt_far_items
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic init_done_o,

    // Final rows from the far engine
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  row_beat_t in_data_i,

    // The same stream to the boxcar
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output row_beat_t out_data_o,

    // Word errors
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned Parts = 3;
  localparam int unsigned PartW = 64;
  localparam int unsigned AddrW = RowW;
  localparam int unsigned RowsW = RowW + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned EventDepth = 4;
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned SequenceW = 2;
  localparam int unsigned EventW = $bits(error_event_t) + EventSpanW;
  localparam int unsigned FillW = $clog2(OutDepth + 1);
  localparam int unsigned ItemBufferBit = 14;

  typedef struct packed {
    logic [GrainSamples-1:0][RowSampleW-1:0] sample;
    logic [CountW-1:0]                               count;
  } word_t;

  localparam int unsigned WordW = $bits(word_t);

  typedef struct packed {
    logic             is_header;
    logic             half;
    logic             last;
    logic [RowW-1:0]  row;
    logic [AddrW-1:0] addr;
    item_header_t     header;
  } read_slot_t;

  // Per-half item state
  logic [Halves-1:0] full_q;
  item_header_t [Halves-1:0] header_q;
  logic [Halves-1:0] header_last_q;
  logic [Halves-1:0][RowW-1:0] first_row_q;
  logic [Halves-1:0][RowsW-1:0] rows_q;
  logic [Halves-1:0][SequenceW-1:0] sequence_q;

  // RAM ports
  logic [Halves-1:0] ram_write;
  logic [Halves-1:0] ram_read;
  logic [Halves-1:0][AddrW-1:0] ram_addr;
  logic [Halves-1:0][Parts-1:0] init_done;
  logic [Halves-1:0][Parts-1:0] granted;
  logic [Halves-1:0][Parts-1:0] rvalid;
  logic [Halves-1:0][Parts-1:0] rpoison;
  logic [Halves-1:0][Parts-1:0] error_found;
  logic [Halves-1:0][WordW-1:0] read_word;
  word_t write_word;

  // Take the far engine's beats into the free half
  logic write_half_q;
  logic write_half_d;
  logic in_item_q;
  logic [AddrW-1:0] write_addr_q;
  logic [RowW-1:0] previous_row_q;
  logic [SequenceW-1:0] write_sequence_q;
  logic ports_free_q;
  logic ports_free_d;
  logic in_ready_q;
  logic in_ready_d;
  logic [Halves-1:0] full_d;
  logic accept;
  logic accept_row;
  logic complete;

  // Take no beat in reset or in the cycle after it, nor while the RAMs initialize. The flag
  // follows the walks' grants a cycle late, so it falls with them after init_i and rises a cycle
  // after the last walk ends.
  assign ports_free_d = !init_i && &granted;

  // Drive in_ready_o from a register, set from the next cycle's grant and full flags
  assign in_ready_d   = ports_free_d && !full_d[write_half_d];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ports_free_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      ports_free_q <= ports_free_d;
      in_ready_q   <= in_ready_d;
    end
  end

  assign in_ready_o = in_ready_q;
  assign accept = in_valid_i && in_ready_o;
  assign accept_row = accept && !in_data_i.is_header;
  assign complete = accept && in_data_i.last;
  assign write_half_d = complete ? !write_half_q : write_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_half_q <= 1'b0;
      in_item_q <= 1'b0;
      write_addr_q <= '0;
      write_sequence_q <= '0;
    end else begin
      write_half_q <= write_half_d;
      if (accept) begin
        in_item_q <= !in_data_i.last;
        write_addr_q <= in_data_i.is_header ? '0 : write_addr_q + AddrW'(1);
        if (complete) begin
          write_sequence_q <= write_sequence_q + SequenceW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && in_data_i.is_header) begin
      header_q[write_half_q] <= in_data_i.header;
      header_last_q[write_half_q] <= in_data_i.last;
      rows_q[write_half_q] <= '0;
    end
    if (accept_row) begin
      previous_row_q <= in_data_i.row;
      rows_q[write_half_q] <= RowsW'(write_addr_q) + RowsW'(1);
      if (write_addr_q == '0) begin
        first_row_q[write_half_q] <= in_data_i.row;
      end
    end
    if (complete) begin
      sequence_q[write_half_q] <= write_sequence_q;
    end
  end

  assign write_word.sample = in_data_i.sample;
  assign write_word.count  = in_data_i.count;

  // Issue the header and then one read per row of the oldest complete half
  logic read_half_q;
  logic reading_q;
  logic [AddrW-1:0] read_addr_q;
  logic [SequenceW-1:0] read_sequence_q;
  logic [FillW-1:0] out_level;
  logic [FillW-1:0] event_level;
  logic [1:0] in_flight;
  logic room;
  logic issue;
  logic issue_header;
  logic issue_row;
  logic release_half;
  read_slot_t issue_slot;
  logic [ReadLatency:1] slot_valid_q;
  read_slot_t slot_q[1:ReadLatency];

  // Keep room in both queues for every beat in flight
  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 1; stage <= ReadLatency; stage++) begin
      in_flight = in_flight + 2'(slot_valid_q[stage]);
    end
  end

  assign room = 32'(out_level) + 32'(in_flight) < OutDepth
      && 32'(event_level) + 32'(in_flight) < EventDepth;
  assign issue = ports_free_q && full_q[read_half_q] && room;
  assign issue_header = issue && !reading_q;
  assign issue_row = issue && reading_q;
  assign release_half = issue_header ? rows_q[read_half_q] == '0
      : issue_row && RowsW'(read_addr_q) + RowsW'(1) == rows_q[read_half_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q <= 1'b0;
      reading_q <= 1'b0;
      read_addr_q <= '0;
      read_sequence_q <= '0;
    end else if (issue) begin
      reading_q   <= !release_half;
      read_addr_q <= issue_header ? '0 : read_addr_q + AddrW'(1);
      if (release_half) begin
        read_half_q <= !read_half_q;
        read_sequence_q <= read_sequence_q + SequenceW'(1);
      end
    end
  end

  // Mark a half full at its last beat and free it at its last read
  always_comb begin
    full_d = full_q;
    for (int unsigned half = 0; half < Halves; half++) begin
      if (complete && write_half_q == half[0]) begin
        full_d[half] = 1'b1;
      end
      if (issue && release_half && read_half_q == half[0]) begin
        full_d[half] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else begin
      full_q <= full_d;
    end
  end

  always_comb begin
    issue_slot = '0;
    issue_slot.is_header = issue_header;
    issue_slot.half = read_half_q;
    issue_slot.last = issue_header ? header_last_q[read_half_q] : release_half;
    issue_slot.row = first_row_q[read_half_q] + read_addr_q;
    issue_slot.addr = read_addr_q;
    issue_slot.header = header_q[read_half_q];
  end

  // Carry every issued beat beside its RAM read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= {slot_valid_q[ReadLatency-1:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q[1] <= issue_slot;
    for (int unsigned stage = 2; stage <= ReadLatency; stage++) begin
      slot_q[stage] <= slot_q[stage-1];
    end
  end

  // Share each half's port between the writer and the reader, which never meet on one half
  for (genvar half = 0; half < Halves; half++) begin : gen_half
    assign ram_write[half] = accept_row && write_half_q == half[0];
    assign ram_read[half]  = issue_row && read_half_q == half[0];
    assign ram_addr[half]  = ram_write[half] ? write_addr_q : read_addr_q;

    for (genvar part = 0; part < Parts; part++) begin : gen_part
      localparam int unsigned Low = part * PartW;
      localparam int unsigned Width = (WordW - Low > PartW) ? PartW : WordW - Low;

      nsp_ecc_ram #(
          .DataW(Width),
          .Depth(MaxDelay)
      ) u_ram (
          .clk_i                (clk_i),
          .rst_ni               (rst_ni),
          .init_i               (init_i),
          .init_done_o          (init_done[half][part]),
          .req_i                (ram_write[half] || ram_read[half]),
          .write_i              (ram_write[half]),
          .addr_i               (ram_addr[half]),
          .wdata_i              (write_word[Low+:Width]),
          .gnt_o                (granted[half][part]),
          .rvalid_o             (rvalid[half][part]),
          .rdata_o              (read_word[half][Low+:Width]),
          .rpoison_o            (rpoison[half][part]),
          .scrub_req_i          (1'b0),
          .scrub_addr_i         ('0),
          .scrub_gnt_o          (),
          .error_valid_o        (error_found[half][part]),
          .error_uncorrectable_o(),
          .error_addr_o         ()
      );
    end
  end

  // Register the end of initialization, which falls in the cycle after init_i as the walks do
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= !init_i && &init_done;
    end
  end

  assign init_done_o = init_done_q;

  // Form the output beat, a poisoned row with value 0 and count 0
  logic slot_valid;
  read_slot_t slot;
  word_t word;
  logic poisoned;
  logic corrected;
  row_beat_t out_beat;

  assign slot_valid = slot_valid_q[ReadLatency];
  assign slot = slot_q[ReadLatency];
  assign word = read_word[slot.half];
  assign poisoned = |rpoison[slot.half];
  assign corrected = |error_found[slot.half] && !poisoned;

  always_comb begin
    out_beat = '0;
    out_beat.is_header = slot.is_header;
    out_beat.last = slot.last;
    if (slot.is_header) begin
      out_beat.header = slot.header;
    end else begin
      out_beat.row = slot.row;
      if (!poisoned) begin
        out_beat.sample = word.sample;
        out_beat.count  = word.count;
      end
    end
  end

  logic out_room;

  nsp_fifo_sync #(
      .Width($bits(row_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (slot_valid),
      .in_ready_o (out_room),
      .in_data_i  (out_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .level_o    (out_level)
  );

  // Report a word error with the item's beam and grain. An uncorrectable word reaches every
  // window that ends within the widest window's span of level samples after it.
  logic event_push;
  logic event_room;
  error_event_t event_in;
  logic [EventSpanW-1:0] span_in;

  assign event_push = slot_valid && !slot.is_header && (poisoned || corrected);

  always_comb begin
    event_in = '0;
    event_in.kind = poisoned ? ErrUncorrectable : ErrCorrectable;
    event_in.unit = UnitFar;
    event_in.beam = slot.header.beam;
    event_in.grain = slot.header.grain;
    event_in.detail = DetailW'(slot.addr);
    event_in.detail[ItemBufferBit] = 1'b1;
    event_in.detail[DetailW-1] = slot.half;
    span_in = '0;
    if (poisoned) begin
      span_in = window_span(slot.header.level);
    end
  end

  nsp_fifo_sync #(
      .Width(EventW),
      .Depth(EventDepth)
  ) u_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (event_push),
      .in_ready_o (event_room),
      .in_data_i  ({event_in, span_in}),
      .out_valid_o(error_valid_o),
      .out_ready_i(error_ready_i),
      .out_data_o ({error_o, error_span_o}),
      .level_o    (event_level)
  );

  // Handshakes
  `NSP_ASSERT(InputHeld, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
  `NSP_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `NSP_ASSERT(ErrorHeld, error_valid_o && !error_ready_i |=> error_valid_o && $stable(error_o)
                         && $stable(error_span_o))
  `NSP_ASSERT(PushWithRoom, slot_valid |-> out_room)
  `NSP_ASSERT(ReadyFromState, in_ready_o == (ports_free_q && !full_q[write_half_q]))
  `NSP_ASSERT(PortsGranted, ports_free_q |-> &granted)
  `NSP_ASSERT(EventWithRoom, event_push |-> event_room)

  // Halves
  `NSP_ASSERT(ReadOnlyComplete, issue |-> full_q[read_half_q])
  `NSP_ASSERT(WriteOnlyFree, accept |-> !full_q[write_half_q])
  `NSP_ASSERT(NeverWriteWhileRead, ram_write[read_half_q] |-> !reading_q && !full_q[read_half_q])
  `NSP_ASSERT(PortsNeverMeet, (ram_write & ram_read) == '0)
  `NSP_ASSERT(ItemsInOrder, issue_header |-> sequence_q[read_half_q] == read_sequence_q)
  `NSP_ASSERT(ReadingOnlyFull, reading_q |-> full_q[read_half_q])
  `NSP_ASSERT(DataBesideRead, slot_valid && !slot.is_header |-> rvalid[slot.half][0])
  `NSP_ASSERT(PartsInStep, (rvalid[0] == '0 || &rvalid[0]) && (rvalid[1] == '0 || &rvalid[1]))

  // Item shape
  `NSP_ASSERT(RowsAscend, accept_row && write_addr_q != '0 |-> in_data_i.row == previous_row_q + 1)
  `NSP_ASSERT(RowsInsideItem, accept_row |-> in_item_q)
  `NSP_ASSERT(HeaderBetweenItems, accept && in_data_i.is_header |-> !in_item_q)
  `NSP_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `NSP_ASSERT_KNOWN(ErrorValidKnown, error_valid_o)

  `NSP_COVER(CoverBothHalvesFull, full_q == '1)
  `NSP_COVER(CoverPoisonedRow, event_push && poisoned)

endmodule
