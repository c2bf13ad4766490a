// Boxcar state record SRAM

`include "nsp_assert.svh"

// A read issued in cycle c returns read_valid_o in cycle c + 3. Writes win the port, so a read is
// taken only in a cycle without a write (read_ready_o). Every level has its own SRAM, split into
// lanes of the ECC RAM wrapper that are read and written together as one record.
module nsp_boxcar_record
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
#(
    parameter int unsigned EventDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization, with the flag of the next cycle
    input  logic init_i,
    output logic init_done_o,
    output logic init_done_next_o,

    // Record reads, tagged for the error report
    input  logic                      read_valid_i,
    output logic                      read_ready_o,
    input  logic    [     LevelW-1:0] read_level_i,
    input  logic    [RecordAddrW-1:0] read_addr_i,
    input  logic    [      BeamW-1:0] read_beam_i,
    input  logic    [     GrainW-1:0] read_grain_i,
    input  logic    [       RowW-1:0] read_row_i,
    output logic                      read_valid_o,
    output record_t                   read_record_o,
    output logic                      read_poison_o,

    // Record writes
    input logic                      write_valid_i,
    input logic    [     LevelW-1:0] write_level_i,
    input logic    [RecordAddrW-1:0] write_addr_i,
    input record_t                   write_record_i,

    // Patrol scrub
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o,

    // Error events of the SRAM
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o
);

  localparam int unsigned HalfDepth = RecordDepth0 / 2;
  localparam int unsigned ScrubRams = 4;
  localparam int unsigned Latency = 3;
  localparam int unsigned EventLevelW = $clog2(EventDepth + 1);

  typedef struct packed {
    logic                   valid;
    logic                   functional;
    logic [LevelW-1:0]      level;
    logic [BeamW-1:0]       beam;
    logic [GrainW-1:0]      grain;
    logic [RowW-1:0]        row;
    logic [RecordAddrW-1:0] addr;
  } tag_t;

  logic [NumLevels-1:0] init_done;
  logic [NumLevels-1:0] init_done_next;
  logic init_done_q;
  logic [NumLevels-1:0] level_req;
  logic [NumLevels-1:0] level_rvalid;
  logic [NumLevels-1:0] level_poison;
  record_t [NumLevels-1:0] level_record;
  logic [NumLevels-1:0] level_scrub_req;
  logic [NumLevels-1:0] level_scrub_gnt;
  logic [NumLevels-1:0] level_scrub_read;
  logic [NumLevels-1:0] level_error;
  logic [NumLevels-1:0] level_uncorrectable;
  logic [RecordAddrW-1:0] access_addr;
  logic [LevelW-1:0] access_level;
  logic read_issue;
  logic event_room;

  // Give the port to writes first
  assign read_ready_o = !write_valid_i && init_done_o && event_room;
  assign read_issue   = read_valid_i && read_ready_o;
  assign access_addr  = write_valid_i ? write_addr_i : read_addr_i;
  assign access_level = write_valid_i ? write_level_i : read_level_i;

  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      level_req[level] = (write_valid_i || read_issue) && access_level == LevelW'(level);
    end
  end

  // Walk every record of every level for the patrol scrub
  logic [ScrubRams-1:0] walk_req;
  logic [ScrubRams-1:0] walk_gnt;
  logic [$clog2(HalfDepth)-1:0] walk_addr;
  scrub_answer_t scrub_answer;

  nsp_scrub_walk #(
      .NumRams(ScrubRams),
      .Depth  (HalfDepth)
  ) u_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(scrub_req_i && !scrub_answer_o.gnt && event_room && init_done_o),
      .answer_o(scrub_answer),
      .ram_req_o(walk_req),
      .ram_addr_o(walk_addr),
      .ram_gnt_i(walk_gnt)
  );

  // Register the scrub answer at the unit's edge, because the walk's grant depends on the
  // functional requests of the same cycle. The request is masked in the cycle of a registered
  // grant, which nsp_ctrl still holds, so every request is granted once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_answer_o <= '0;
    end else begin
      scrub_answer_o <= scrub_answer;
    end
  end

  // Hold scrubs back in cycles with a functional access, so that one answer returns per cycle.
  // Level 0 is twice as deep, so the walk covers it as two RAMs.
  logic functional;
  assign functional = write_valid_i || read_valid_i;
  assign level_scrub_req = functional ? '0 : {walk_req[3], walk_req[2], walk_req[1] || walk_req[0]};
  assign walk_gnt = {
    level_scrub_gnt[2],
    level_scrub_gnt[1],
    level_scrub_gnt[0] && walk_req[1],
    level_scrub_gnt[0] && walk_req[0]
  };

  // Level SRAMs
  for (genvar level = 0; level < NumLevels; level++) begin : gen_level
    localparam int unsigned Lanes = record_lanes(level);
    localparam int unsigned LaneW = record_lane_bits(level);
    localparam int unsigned Bits = record_bits(level);
    localparam int unsigned Samples = GrainSamples >> level;
    localparam int unsigned Depth = (level == 0) ? RecordDepth0 : HalfDepth;
    localparam int unsigned AddrW = $clog2(Depth);

    logic [Lanes*LaneW-1:0] wdata;
    logic [Lanes*LaneW-1:0] rdata;
    logic [AddrW-1:0] addr;
    logic [AddrW-1:0] scrub_addr;
    logic [Lanes-1:0] lane_init_done;
    logic [Lanes-1:0] lane_rvalid;
    logic [Lanes-1:0] lane_poison;
    logic [Lanes-1:0] lane_scrub_gnt;
    logic [Lanes-1:0] lane_error;
    logic [Lanes-1:0] lane_uncorrectable;
    logic init_busy;
    logic init_walk_done;
    logic [AddrW-1:0] init_addr;

    // The error address is the access address, which the tags already carry
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Lanes-1:0][AddrW-1:0] lane_error_addr;
    logic [Lanes-1:0] lane_gnt;
    /* verilator lint_on UNUSEDSIGNAL */

    assign addr = AddrW'(access_addr);
    if (level == 0) begin : gen_full_scrub
      assign scrub_addr = {walk_req[1], walk_addr};
    end else begin : gen_half_scrub
      assign scrub_addr = walk_addr;
    end

    // Pack the record with the previous item
    assign wdata = (Lanes * LaneW)'({
      write_record_i.previous.count,
      write_record_i.previous.samples[Samples-1:0],
      write_record_i[RecordBaseW-1:0]
    });

    // Unpack the record with the previous item
    always_comb begin
      level_record[level] = '0;
      level_record[level][RecordBaseW-1:0] = rdata[RecordBaseW-1:0];
      for (int unsigned k = 0; k < Samples; k++) begin
        level_record[level].previous.samples[k] = rdata[RecordBaseW+RowSampleW*k+:RowSampleW];
      end
      level_record[level].previous.count = rdata[RecordBaseW+RowSampleW*Samples+:CountW];
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
      nsp_ecc_ram #(
          .DataW(LaneW),
          .Depth(Depth)
      ) u_ram (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .init_i(init_i),
          .init_done_o(lane_init_done[lane]),
          .req_i(level_req[level]),
          .write_i(write_valid_i),
          .addr_i(addr),
          .wdata_i(wdata[lane*LaneW+:LaneW]),
          .gnt_o(lane_gnt[lane]),
          .rvalid_o(lane_rvalid[lane]),
          .rdata_o(rdata[lane*LaneW+:LaneW]),
          .rpoison_o(lane_poison[lane]),
          .scrub_req_i(level_scrub_req[level]),
          .scrub_addr_i(scrub_addr),
          .scrub_gnt_o(lane_scrub_gnt[lane]),
          .error_valid_o(lane_error[lane]),
          .error_uncorrectable_o(lane_uncorrectable[lane]),
          .error_addr_o(lane_error_addr[lane])
      );
    end

    assign init_done[level] = &lane_init_done;
    assign level_rvalid[level] = lane_rvalid[0];
    assign level_poison[level] = |lane_poison;
    // A lane with a queued write-back skips the scrub read, so the walk steps only when every
    // lane has read the word. Reads of single lanes are still tagged for their error reports.
    assign level_scrub_gnt[level] = &lane_scrub_gnt;
    assign level_scrub_read[level] = |lane_scrub_gnt;
    assign level_error[level] = |lane_error;
    assign level_uncorrectable[level] = |(lane_error & lane_uncorrectable);

    // Padding above the record's bits is written as zero and never read
    logic unused_padding;
    assign unused_padding = ^rdata[Lanes*LaneW-1:Bits];

    // Follow the lanes' initialization walk, so that init_done_o can be registered a cycle
    // ahead. The wrappers hide their walks, so this one repeats them word for word, with the
    // walk length of the RAM wrapper's tiling rule.
    localparam int unsigned CodeW = LaneW + nsp_secded_pkg::CheckW;
    localparam nsp_ram_pkg::macro_e LaneMacro = nsp_ram_pkg::pick_macro(CodeW, Depth, 1'b0);
    localparam int unsigned MacroDepth = int'(nsp_ram_pkg::Macros[LaneMacro].depth);
    localparam int unsigned WalkWords = (CodeW * Depth <= nsp_ram_pkg::FlopLimit) ? Depth
        : (Depth < MacroDepth) ? Depth : MacroDepth;

    nsp_init_walk #(
        .AddrW(AddrW)
    ) u_init_walk (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .init_i(init_i),
        .last_i(AddrW'(WalkWords - 1)),
        .busy_o(init_busy),
        .done_o(init_walk_done),
        .addr_o(init_addr)
    );

    assign init_done_next[level] = init_busy ? (init_addr == AddrW'(WalkWords - 1))
        : (init_walk_done && !init_i);

    `NSP_ASSERT(InitWalkFollowed, init_walk_done == init_done[level] && init_busy == !lane_gnt[0])
    `NSP_ASSERT(LanesTogether, (lane_rvalid == '0) || (&lane_rvalid))
  end

  // Register the end of initialization from the walks' next states, because the done flags of
  // every lane otherwise reach the port through one wide AND
  assign init_done_next_o = &init_done_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_next_o;
    end
  end

  assign init_done_o = init_done_q;

  // Tag each access for the answer three cycles later
  tag_t tag_q[1:Latency];
  tag_t issue_tag;

  always_comb begin
    issue_tag = '0;
    issue_tag.valid = read_issue || (level_scrub_read != '0);
    issue_tag.functional = read_issue;
    issue_tag.level = read_level_i;
    issue_tag.beam = read_beam_i;
    issue_tag.grain = read_grain_i;
    issue_tag.row = read_row_i;
    issue_tag.addr = read_addr_i;
    if (!read_issue) begin
      for (int unsigned level = 0; level < NumLevels; level++) begin
        if (level_scrub_read[level]) begin
          issue_tag.level = LevelW'(level);
        end
      end
      issue_tag.addr = (level_scrub_read[0]) ? RecordAddrW'({walk_req[1], walk_addr}) :
          RecordAddrW'(walk_addr);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= Latency; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[1] <= issue_tag;
      for (int unsigned stage = 2; stage <= Latency; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Return the record of the level read
  tag_t answer;
  assign answer = tag_q[Latency];
  assign read_valid_o = answer.valid && answer.functional;
  assign read_record_o = level_record[answer.level];
  assign read_poison_o = level_poison[answer.level];

  // Report every error the level finds, with the row for a functional read
  error_event_t found;
  logic [EventSpanW-1:0] found_span;
  logic found_valid;
  logic uncorrectable;

  assign found_valid   = answer.valid && level_error[answer.level];
  assign uncorrectable = level_uncorrectable[answer.level];

  always_comb begin
    found = '0;
    found.unit = UnitBoxcar;
    found_span = '0;
    if (answer.functional) begin
      found.kind   = uncorrectable ? ErrUncorrectable : ErrCorrectable;
      found.beam   = answer.beam;
      found.grain  = answer.grain;
      found.detail = DetailW'(answer.row);
      found_span   = uncorrectable ? record_loss_span(answer.level) : '0;
    end else begin
      found =
          scrub_find_event(uncorrectable, UnitBoxcar, DetailW'(answer.level), GrainW'(answer.addr));
    end
  end

  // Reads and scrubs wait while the queue could not take what is in flight
  logic [EventLevelW-1:0] event_level;
  assign event_room = 32'(event_level) + Latency + 1 <= EventDepth;

  nsp_fifo_sync #(
      .Width(EventSpanW + $bits(error_event_t)),
      .Depth(EventDepth)
  ) u_events (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(found_valid),
      .in_ready_o(),
      .in_data_i({found_span, found}),
      .out_valid_o(error_valid_o),
      .out_ready_i(error_ready_i),
      .out_data_o({error_span_o, error_o}),
      .level_o(event_level)
  );

  `NSP_ASSERT(EventRoom, found_valid |-> event_level < EventLevelW'(EventDepth))
  `NSP_ASSERT(OnlyLostRecordsSpan,
              error_valid_o && error_span_o != '0 |-> error_o.kind == ErrUncorrectable)
  `NSP_ASSERT(AccessOnlyAfterInit, write_valid_i |-> init_done_o)
  `NSP_ASSERT(InitDoneMatchesLanes, init_done_o == &init_done)
  `NSP_ASSERT(OneScrubLevel, $onehot0(level_scrub_read))
  `NSP_ASSERT(ScrubOnlyIdle, level_scrub_read != '0 |-> !write_valid_i && !read_issue)
  `NSP_ASSERT(ReadAnswered, read_issue |-> ##3 read_valid_o)
  `NSP_ASSERT(AnswerFromLevel, read_valid_o |-> level_rvalid[answer.level])
  `NSP_ASSERT_KNOWN(ReadValidKnown, read_valid_o)
  `NSP_ASSERT_KNOWN(ErrorValidKnown, error_valid_o)

endmodule
