// Ladder grain buffer

`include "nsp_assert.svh"

// The buffer is a circular queue of 576-bit words in nine SECDED banks that work in lockstep. An
// item takes one header word and one word per sample pair of a channel group, in arrival order.
// The header beat from nsp_rfi carries the item's last channel group in its group field, so the
// header word holds the item's length and the read side needs no tag bit per word.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_ladder_buffer
  import nsp_pkg::*;
#(
    parameter int unsigned FirstRam = 0,
    localparam int unsigned Banks = 9,
    localparam int unsigned Depth = MaxBeamChannels / GroupChannels * MaxSpan / 2
        + MaxBeams * MaxSpan / GrainSamples,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned FillW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Buffer initialization
    input  logic init_i,
    output logic init_done_o,
    output logic init_done_next_o,

    // Cleaned samples in work order
    input  logic        in_valid_i,
    output logic        in_ready_o,
    output logic        in_ready_next_o,
    input  clean_beat_t in_data_i,

    // The same samples, read back in the same order
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output clean_beat_t out_data_o,

    // Buffer errors and scrub finds, taken by the unit's event merge
    output logic         error_valid_o,
    input  logic         error_ready_i,
    output error_event_t error_o,

    // Patrol scrub of the banks
    input  logic [Banks-1:0] scrub_req_i,
    input  logic [AddrW-1:0] scrub_addr_i,
    output logic [Banks-1:0] scrub_gnt_o
);

  localparam int unsigned BeatW = GroupChannels * (CleanW + 1);
  localparam int unsigned WordW = Banks * GranuleW;
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned ReadDepth = 6;
  localparam int unsigned ReadLevelW = $clog2(ReadDepth + 1);
  localparam int unsigned LowBank = (BeatW - 1) / GranuleW;
  localparam int unsigned HighBank = BeatW / GranuleW;

  typedef struct packed {
    item_header_t      header;
    logic [GroupW-1:0] last_group;
    logic              header_only;
  } record_t;

  localparam int unsigned RecordBanks = ($bits(record_t) + GranuleW - 1) / GranuleW;
  localparam int unsigned Copies = Banks / RecordBanks;

  // Words that a bank's initialization walk writes, one macro row by the RAM wrapper's tiling rule
  localparam int unsigned BankCodeW = GranuleW + CheckW;
  localparam nsp_ram_pkg::macro_e BankMacro = nsp_ram_pkg::pick_macro(BankCodeW, Depth, 1'b0);
  localparam int unsigned MacroDepth = int'(nsp_ram_pkg::Macros[BankMacro].depth);
  localparam int unsigned WalkWords = (BankCodeW * Depth <= nsp_ram_pkg::FlopLimit) ? Depth
      : (Depth < MacroDepth) ? Depth : MacroDepth;
  localparam int unsigned WalkAddrW = (WalkWords > 1) ? $clog2(WalkWords) : 1;

  typedef struct packed {
    logic [Banks-1:0] poison;
    logic [Banks-1:0] corrected;
    logic [WordW-1:0] data;
  } read_word_t;

  if (2 * BeatW != WordW || Copies < 2) begin : gen_size_check
    $fatal(1, "a word must hold two beats exactly and at least two header copies");
  end

  // Pointers and occupancy
  logic [AddrW-1:0] write_addr_q;
  logic [AddrW-1:0] read_addr_q;
  logic [FillW-1:0] fill_q;
  logic [FillW-1:0] fill_d;
  logic ready_q;
  logic write;
  logic read_issue;
  logic read_room;
  logic [ReadLevelW:0] read_committed;
  logic [$clog2(ReadLatency + 1)-1:0] read_in_flight;

  // Bank ports
  logic [Banks-1:0] bank_init_done;
  logic walk_busy;
  logic walk_done;
  logic [WalkAddrW-1:0] walk_addr;
  logic [Banks-1:0] bank_gnt;
  logic [Banks-1:0] bank_rvalid;
  logic [Banks-1:0] bank_error;
  logic [Banks-1:0] bank_uncorrectable;
  logic [Banks-1:0][AddrW-1:0] bank_error_addr;
  logic [WordW-1:0] write_word;
  logic [WordW-1:0] bank_rdata;
  read_word_t returned;

  // Read queue
  logic [ReadLatency-1:0] in_flight_q;
  logic [ReadLevelW-1:0] read_level;
  logic read_ready;
  logic head_valid;
  logic head_pop;
  read_word_t head;

  // Beat parser
  logic expect_header_q;
  logic odd_q;
  logic [GroupW-1:0] group_q;
  logic [2:0] sample_q;
  item_header_t item_header_q;
  logic [GroupW-1:0] last_group_q;
  record_t record;
  logic record_poison;
  logic record_repaired;
  logic beat_valid;
  logic beat_ready;
  logic beat_moves;
  clean_beat_t beat;
  logic beat_poison;
  logic word_corrected;

  // Errors
  logic scrub_find_valid_q;
  error_event_t scrub_find_q;
  logic scrub_find_arrives;
  logic scrub_room;
  logic event_push;
  logic event_ready;
  error_event_t event_data;
  logic item_event;

  // Even beat of the current pair
  logic [BeatW-1:0] even_q;
  logic [BeatW-1:0] in_beat;
  record_t in_record;

  assign init_done_o = &bank_init_done;

  // Follow the banks' initialization walk, so that the unit can register its done and ready flags
  // a cycle ahead. The wrappers hide their walks, so this one repeats them word for word.
  nsp_init_walk #(
      .AddrW(WalkAddrW)
  ) u_bank_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .last_i(WalkAddrW'(WalkWords - 1)),
      .busy_o(walk_busy),
      .done_o(walk_done),
      .addr_o(walk_addr)
  );

  assign init_done_next_o = walk_busy ? (walk_addr == WalkAddrW'(WalkWords - 1))
      : (walk_done && !init_i);

  // Take input while the banks are initialized and a word is free, registered from the next fill
  assign in_ready_next_o = init_done_next_o && (fill_d != FillW'(Depth));
  assign in_ready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= in_ready_next_o;
    end
  end

  // Write a header word on every header beat and a pair word on every odd sample
  assign write   = in_valid_i && in_ready_o && (in_data_i.is_header || in_data_i.sample[0]);
  assign in_beat = {in_data_i.weight, in_data_i.value};

  always_comb begin
    in_record.header = in_data_i.header;
    in_record.last_group = in_data_i.group;
    in_record.header_only = in_data_i.last;
  end

  // Copy the header record into every bank pair, so a header word survives an uncorrectable bank
  always_comb begin
    write_word = '0;
    if (in_data_i.is_header) begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        write_word[copy*RecordBanks*GranuleW+:$bits(record_t)] = in_record;
      end
    end else begin
      write_word = {in_beat, even_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_q <= '0;
    end else if (in_valid_i && in_ready_o && !in_data_i.is_header && !in_data_i.sample[0]) begin
      even_q <= in_beat;
    end
  end

  // Read in the cycles that no write takes, with room reserved for every read in flight
  assign read_in_flight = $bits(read_in_flight)'($countones(in_flight_q));
  assign read_committed = (ReadLevelW + 1)'(read_level) + (ReadLevelW + 1)'(read_in_flight);
  assign read_room = init_done_o && (fill_q != '0)
      && (read_committed < (ReadLevelW + 1)'(ReadDepth));
  assign read_issue = read_room && !write;

  // Count the words held
  always_comb begin
    fill_d = fill_q;
    if (write) begin
      fill_d = fill_q + 1'b1;
    end else if (read_issue) begin
      fill_d = fill_q - 1'b1;
    end
  end

  // Step the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      fill_q <= '0;
      in_flight_q <= '0;
    end else begin
      if (write) begin
        write_addr_q <= (write_addr_q == AddrW'(Depth - 1)) ? '0 : write_addr_q + 1'b1;
      end
      if (read_issue) begin
        read_addr_q <= (read_addr_q == AddrW'(Depth - 1)) ? '0 : read_addr_q + 1'b1;
      end
      fill_q <= fill_d;
      in_flight_q <= {in_flight_q[ReadLatency-2:0], read_issue};
    end
  end

  // Banks
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    nsp_ecc_ram #(
        .DataW(GranuleW),
        .Depth(Depth)
    ) u_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_i(init_i),
        .init_done_o(bank_init_done[bank]),
        .req_i(write || read_room),
        .write_i(write),
        .addr_i(write ? write_addr_q : read_addr_q),
        .wdata_i(write_word[bank*GranuleW+:GranuleW]),
        .gnt_o(bank_gnt[bank]),
        .rvalid_o(bank_rvalid[bank]),
        .rdata_o(bank_rdata[bank*GranuleW+:GranuleW]),
        .rpoison_o(returned.poison[bank]),
        .scrub_req_i(scrub_req_i[bank] && scrub_room),
        .scrub_addr_i(scrub_addr_i),
        .scrub_gnt_o(scrub_gnt_o[bank]),
        .error_valid_o(bank_error[bank]),
        .error_uncorrectable_o(bank_uncorrectable[bank]),
        .error_addr_o(bank_error_addr[bank])
    );

    assign returned.corrected[bank] = bank_error[bank] && !bank_uncorrectable[bank];
  end

  assign returned.data = bank_rdata;

  // Hold returned words for the parser
  nsp_fifo_sync #(
      .Width($bits(read_word_t)),
      .Depth(ReadDepth)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bank_rvalid[0]),
      .in_ready_o (read_ready),
      .in_data_i  (returned),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .level_o    (read_level)
  );

  // Take the first header copy whose banks all decode
  always_comb begin
    record = record_t'(head.data[$bits(record_t)-1:0]);
    record_poison = 1'b1;
    for (int copy = Copies - 1; copy >= 0; copy--) begin
      if (head.poison[copy*RecordBanks+:RecordBanks] == '0) begin
        record = record_t'(head.data[copy*RecordBanks*GranuleW+:$bits(record_t)]);
        record_poison = 1'b0;
      end
    end
    record_repaired = !record_poison && (head.poison != '0);
  end

  // Split each word into its two beats
  always_comb begin
    logic [BeatW-1:0] half;
    half = odd_q ? head.data[WordW-1:BeatW] : head.data[BeatW-1:0];
    beat_poison = odd_q ? (head.poison[Banks-1:HighBank] != '0) : (head.poison[LowBank:0] != '0);
    beat = '0;
    if (expect_header_q) begin
      beat.is_header = 1'b1;
      beat.header = record.header;
      beat.last = record.header_only;
    end else begin
      beat.header = item_header_q;
      beat.group = group_q;
      beat.sample = SpanIndexW'(sample_q);
      beat.last_group = group_q == last_group_q;
      beat.last = beat.last_group && (sample_q == 3'(GrainSamples - 1));
      if (!beat_poison) begin
        {beat.weight, beat.value} = half;
      end
    end
  end

  // Report a word's errors once, with its first beat
  assign word_corrected = head.corrected != '0;
  assign item_event = head_valid && (expect_header_q
      ? (word_corrected || head.poison != '0)
      : (!odd_q && (word_corrected || head.poison != '0)));
  assign beat_valid = head_valid && !(item_event && !event_ready) && !scrub_find_valid_q;
  assign beat_moves = beat_valid && beat_ready;
  assign head_pop = beat_moves && (expect_header_q || odd_q);

  always_comb begin
    event_data.unit   = UnitLadder;
    event_data.beam   = expect_header_q ? record.header.beam : item_header_q.beam;
    event_data.grain  = expect_header_q ? record.header.grain : item_header_q.grain;
    event_data.detail = DetailW'(group_q) | DetailW'(1 << (DetailW - 1));
    if (expect_header_q) begin
      event_data.detail = DetailW'(3 << (DetailW - 2));
    end
    if (expect_header_q) begin
      event_data.kind = record_poison ? ErrUncorrectable : ErrCorrectable;
    end else begin
      event_data.kind = (head.poison != '0) ? ErrUncorrectable : ErrCorrectable;
    end
    event_push = item_event && beat_moves;
    if (scrub_find_valid_q) begin
      event_data = scrub_find_q;
      event_push = 1'b1;
    end
  end

  // Step through the item's groups and samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_header_q <= 1'b1;
      odd_q <= 1'b0;
      group_q <= '0;
      sample_q <= '0;
      item_header_q <= '0;
      last_group_q <= '0;
    end else if (beat_moves) begin
      if (expect_header_q) begin
        item_header_q <= record.header;
        last_group_q <= record.last_group;
        expect_header_q <= record.header_only;
        odd_q <= 1'b0;
        group_q <= '0;
        sample_q <= '0;
      end else begin
        odd_q <= !odd_q;
        sample_q <= sample_q + 1'b1;
        if (sample_q == 3'(GrainSamples - 1)) begin
          group_q <= group_q + 1'b1;
        end
        if (beat.last) begin
          expect_header_q <= 1'b1;
        end
      end
    end
  end

  // Register the output beat
  nsp_skid_buffer #(
      .Width($bits(clean_beat_t))
  ) u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid),
      .in_ready_o (beat_ready),
      .in_data_i  (beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o)
  );

  // Hold a scrub find until the event queue takes it. Scrub reads wait while one is held or in
  // flight, and a held find blocks the parser for a cycle, so no find is lost.
  assign scrub_find_arrives = |(bank_error & ~bank_rvalid);
  assign scrub_room = !scrub_find_valid_q && !scrub_find_arrives;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_find_valid_q <= 1'b0;
      scrub_find_q <= '0;
    end else begin
      if (scrub_find_valid_q && event_ready) begin
        scrub_find_valid_q <= 1'b0;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_error[bank] && !bank_rvalid[bank]) begin
          scrub_find_valid_q <= 1'b1;
          scrub_find_q <= scrub_find_event(
              bank_uncorrectable[bank],
              UnitLadder,
              DetailW'(FirstRam + bank),
              GrainW'(bank_error_addr[bank])
          );
        end
      end
    end
  end

  // Hand events to the unit's queue, which takes one whenever it has room
  assign error_valid_o = event_push;
  assign error_o = event_data;
  assign event_ready = error_ready_i;

  // Check the handshakes, the occupancy and the lockstep of the banks
  logic [FillW-1:0] pointer_distance;

  assign pointer_distance = (write_addr_q >= read_addr_q) ? FillW'(write_addr_q - read_addr_q)
      : FillW'(Depth) - FillW'(read_addr_q - write_addr_q);

  `NSP_ASSERT(FillInRange, fill_q <= FillW'(Depth))
  `NSP_ASSERT(NoWriteWhenFull, write |-> fill_q < FillW'(Depth))
  `NSP_ASSERT(NoReadWhenEmpty, read_issue |-> fill_q != '0)
  `NSP_ASSERT(FillMatchesPointers, (fill_q == FillW'(Depth) ? '0 : fill_q) == pointer_distance)
  `NSP_ASSERT(NoInputBeforeInit, !init_done_o |-> !in_ready_o)
  `NSP_ASSERT(BankWalkFollowed, walk_done == init_done_o && walk_busy == !bank_gnt[0])
  `NSP_ASSERT(DoneAhead, init_done_o == $past(init_done_next_o))
  `NSP_ASSERT(ReadyMatchesFill, in_ready_o == (init_done_o && (fill_q != FillW'(Depth))))
  `NSP_ASSERT(BanksGrant, (write || read_issue) |-> &bank_gnt)
  `NSP_ASSERT(BanksReturnTogether, bank_rvalid[0] |-> &bank_rvalid)
  `NSP_ASSERT(ReturnsAlwaysFit, bank_rvalid[0] |-> read_ready)
  `NSP_ASSERT(ScrubFindNotOverwritten, scrub_find_valid_q && !event_ready |-> !scrub_find_arrives)
  `NSP_ASSERT(OneScrubFind, $onehot0(bank_error & ~bank_rvalid))
  `NSP_ASSERT(ItemEventsFit, event_push && !scrub_find_valid_q |-> event_ready)
  `NSP_ASSERT(InputHoldsWhileStalled, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i
                                                                                             ))
  `NSP_ASSERT(OutputHoldsWhileStalled, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                       (out_data_o))
  `NSP_ASSERT(ErrorHoldsWhileStalled, error_valid_o && !error_ready_i |=> error_valid_o && $stable
                                      (error_o))
  `NSP_COVER(BufferFull, fill_q == FillW'(Depth))
  `NSP_COVER(HeaderCopyRepaired, head_pop && expect_header_q && record_repaired)

endmodule
