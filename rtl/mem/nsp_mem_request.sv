// Memory request arbiter and region check

`include "nsp_assert.svh"

module nsp_mem_request
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
#(
    parameter int unsigned WeightW = 4,
    parameter int unsigned RingInterval = 256
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                live_i,
    input logic                                init_busy_i,
    input logic [ NumEpochs-1:0][AxiAddrW-1:0] data_base_i,
    input logic [ NumEpochs-1:0][AxiAddrW-1:0] beam_stride_i,
    input logic [NumClients-1:0][ WeightW-1:0] weight_i,

    // Client requests
    input  logic         [NumClients-1:0] req_valid_i,
    output logic         [NumClients-1:0] req_ready_o,
    input  mem_request_t [NumClients-1:0] req_i,

    // Room behind the issue stage
    input logic [NumClients-1:0] read_room_i,
    input logic [NumClients-1:0] write_room_i,

    // Granted reads and issued requests
    output logic       grant_read_o,
    output logic       issue_valid_o,
    output mem_issue_t issue_o,

    // Region violations
    output logic         region_event_valid_o,
    output error_event_t region_event_o
);

  localparam int unsigned WideW = AxiAddrW + BeamW + 1;
  localparam int unsigned Partials = 8;
  localparam int unsigned PageBytes = PageBeats * BeatBytes;
  localparam int unsigned PageEndW = PageBeatW + 1;
  localparam int unsigned LowW = WideW / 2;
  localparam int unsigned HighW = WideW - LowW;
  localparam int unsigned RingWaitW = $clog2(MaxBurstBeats * RingInterval);

  typedef logic [WideW-1:0] wide_t;

  // A sum kept as two vectors without carry propagation
  typedef struct packed {
    wide_t sums;
    wide_t carries;
  } redundant_t;

  // A sum whose low half is added and whose high half is still two vectors
  typedef struct packed {
    logic [HighW-1:0] sums_high;
    logic [HighW-1:0] carries_high;
    logic             carry_in;
    logic [LowW-1:0]  low;
  } half_sum_t;

  // Halves of a compare, the high halves decided and the low halves compared
  typedef struct packed {
    logic high_less;
    logic high_equal;
    logic low_less;
  } compare_t;

  // Add three vectors with full adders
  function automatic redundant_t compress(wide_t a, wide_t b, wide_t c);
    redundant_t result;
    result.sums = a ^ b ^ c;
    result.carries = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Add the low halves of a redundant sum
  function automatic half_sum_t add_low(redundant_t value);
    half_sum_t result;
    {result.carry_in, result.low} = (LowW + 1)'(value.sums[LowW-1:0])
        + (LowW + 1)'(value.carries[LowW-1:0]);
    result.sums_high = value.sums[WideW-1:LowW];
    result.carries_high = value.carries[WideW-1:LowW];
    return result;
  endfunction

  // Add the high halves with the carry of the low halves
  function automatic wide_t add_high(half_sum_t value);
    return {value.sums_high + value.carries_high + HighW'(value.carry_in), value.low};
  endfunction

  // Compare a below b, half by half
  function automatic compare_t compare_halves(wide_t a, wide_t b);
    compare_t result;
    result.high_less  = a[WideW-1:LowW] < b[WideW-1:LowW];
    result.high_equal = a[WideW-1:LowW] == b[WideW-1:LowW];
    result.low_less   = a[LowW-1:0] < b[LowW-1:0];
    return result;
  endfunction

  function automatic logic less(compare_t value);
    return value.high_less || (value.high_equal && value.low_less);
  endfunction

  logic [NumClients-1:0] held_valid;
  logic [NumClients-1:0] held_ready;
  mem_held_t [NumClients-1:0] held;
  logic [NumClients-1:0] eligible;
  logic [RingWaitW-1:0] ring_wait_q;
  logic ring_open;
  logic [NumClients-1:0] grant;
  mem_held_t granted;
  wide_t [NumClients-1:0] client_base;
  logic [NumClients-1:0][AxiAddrW-1:0] client_stride;
  wide_t granted_base;
  logic [AxiAddrW-1:0] granted_stride;

  logic [NumEpochs-1:0][AxiAddrW-1:0] data_base_q;
  logic [NumEpochs-1:0][AxiAddrW-1:0] beam_stride_q;
  half_sum_t [NumEpochs-1:0] base_end_half_q;
  wide_t [NumEpochs-1:0] base_end_q;
  logic [AxiAddrW-1:0] stride_q;

  logic [IssueStages:1] valid_q;
  mem_held_t [IssueStages:1] held_q;
  logic [IssueStages-1:2] bad_shape_q;
  wide_t offset_q;
  wide_t base_q;
  redundant_t low_redundant_q;
  redundant_t high_redundant_q;
  half_sum_t address_half_q;
  half_sum_t end_half_q;
  half_sum_t low_half_q;
  half_sum_t high_half_q;
  wide_t address_q[IssueStages:3];
  wide_t end_address_q[4:3];
  wide_t low_q;
  wide_t high_q;
  compare_t below_q;
  compare_t above_q;
  logic overflow_q;
  logic violation_q;

  wide_t partial[Partials];
  redundant_t product;
  logic [PageBeatW:0] page_end;
  logic burst_legal;
  logic [AxiAddrW-1:0] region_offset;

  // Hold each client request in a skid buffer
  for (genvar client = 0; client < NumClients; client++) begin : gen_client
    mem_held_t incoming;
    logic skid_valid;
    logic skid_ready;
    logic ready_d;
    logic ready_q;

    always_comb begin
      incoming.request = req_i[client];
      incoming.request.client = mem_client_e'(client);
      incoming.stale = req_i[client].stale;
    end

    nsp_skid_buffer #(
        .Width($bits(mem_held_t))
    ) u_skid (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(skid_valid),
        .in_ready_o(skid_ready),
        .in_data_i(incoming),
        .out_valid_o(held_valid[client]),
        .out_ready_i(held_ready[client]),
        .out_data_o(held[client])
    );

    assign skid_valid = req_valid_i[client] && live_i;

    // Register the skid buffer's next ready for the port
    // The skid's own ready drives the selects of every held bit, a tree too deep for the unit's
    // output budget. The skid has room next cycle when its output moves on now, or when it has
    // room now and takes nothing.
    assign ready_d = !held_valid[client] || held_ready[client] || (skid_ready && !skid_valid);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= ready_d;
      end
    end

    assign req_ready_o[client] = ready_q;

    assign eligible[client] = held_valid[client] && !init_busy_i
        && (held[client].request.write ? write_room_i[client] : read_room_i[client])
        && (ring_open || client != int'(ClientCand));
    assign held_ready[client] = grant[client];

    // Look up the region of the request's own epoch
    assign client_base[client] = held[client].request.search ?
        wide_t'(data_base_q[held[client].request.epoch]) : '0;
    assign client_stride[client] = beam_stride_q[held[client].request.epoch];

    `NSP_ASSERT(ReadyMatchesSkid, req_ready_o[client] == (skid_ready && live_i))
    `NSP_ASSERT(RequestClientMatches,
                req_valid_i[client] && req_ready_o[client]
                |-> req_i[client].client == mem_client_e'(client))
    `NSP_ASSERT(RequestBurstLegal,
                req_valid_i[client] && req_ready_o[client]
                |-> req_i[client].beats != '0 && req_i[client].beats <= BurstW'(MaxBurstBeats))
    `NSP_ASSERT(RequestWithinPage,
                req_valid_i[client] && req_ready_o[client]
                |-> (PageBeatW + 1)'(req_i[client].beat_addr[PageBeatW-1:0])
                    + (PageBeatW + 1)'(req_i[client].beats) <= (PageBeatW + 1)'(PageBeats))
    `NSP_ASSERT(RequestKindConsistent,
                req_valid_i[client] && req_ready_o[client]
                |-> req_i[client].raw == (client == int'(ClientCand))
                    && req_i[client].search == !req_i[client].raw)
    `NSP_ASSERT(RequestHeld,
                req_valid_i[client] && !req_ready_o[client] && live_i
                |=> req_valid_i[client] && $stable(
                    req_i[client]
                ))
  end

  // Space the ring's grants by RingInterval cycles per beat, so that the ring never takes more
  // than its fixed share of the port, however long a candidate burst lasts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wait_q <= '0;
    end else if (grant[ClientCand]) begin
      ring_wait_q <= RingWaitW'(held[ClientCand].request.beats * RingInterval - 1);
    end else if (!ring_open) begin
      ring_wait_q <= ring_wait_q - 1'b1;
    end
  end

  assign ring_open = ring_wait_q == '0;

  // Arbitrate between eligible clients
  nsp_wrr_arbiter #(
      .Num(NumClients),
      .WeightW(WeightW)
  ) u_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(eligible),
      .weight_i(weight_i),
      .ready_i(1'b1),
      .gnt_o(grant)
  );

  always_comb begin
    granted = '0;
    granted_base = '0;
    granted_stride = '0;
    for (int unsigned client = 0; client < NumClients; client++) begin
      granted |= grant[client] ? held[client] : '0;
      granted_base |= grant[client] ? client_base[client] : '0;
      granted_stride |= grant[client] ? client_stride[client] : '0;
    end
  end

  assign grant_read_o = (|grant) && !granted.request.write;

  // Register the region configuration of every epoch, and the end of beam 0's region in two
  // halves. An epoch's configuration is written long before its first request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_base_q   <= '0;
      beam_stride_q <= '0;
      base_end_half_q <= '0;
      base_end_q    <= '0;
    end else begin
      data_base_q   <= data_base_i;
      beam_stride_q <= beam_stride_i;
      for (int unsigned epoch = 0; epoch < NumEpochs; epoch++) begin
        base_end_half_q[epoch] <= add_low(
            '{sums: wide_t'(data_base_q[epoch]), carries: wide_t'(beam_stride_q[epoch])}
        );
        base_end_q[epoch] <= add_high(base_end_half_q[epoch]);
      end
    end
  end

  // Form the partial products of beam times stride from the registered grant
  always_comb begin
    for (int unsigned index = 0; index < Partials; index++) begin
      partial[index] = '0;
      if (index < BeamW && held_q[1].request.beam[index%BeamW]) begin
        partial[index] = wide_t'(stride_q) << index;
      end
    end
  end

  // Compress the partial products to two vectors
  always_comb begin
    redundant_t first;
    redundant_t second;
    redundant_t third;
    redundant_t fourth;
    redundant_t fifth;
    first   = compress(partial[0], partial[1], partial[2]);
    second  = compress(partial[3], partial[4], partial[5]);
    third   = compress(first.sums, first.carries, second.sums);
    fourth  = compress(second.carries, partial[6], partial[7]);
    fifth   = compress(third.sums, third.carries, fourth.sums);
    product = compress(fifth.sums, fifth.carries, fourth.carries);
  end

  assign page_end = PageEndW'(held_q[1].request.beat_addr[PageBeatW-1:0])
      + PageEndW'(held_q[1].request.beats);
  assign burst_legal = held_q[1].request.beats != '0
      && held_q[1].request.beats <= BurstW'(MaxBurstBeats) && page_end <= PageEndW'(PageBeats);

  // Advance the valid flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[IssueStages-1:1], |grant};
    end
  end

  // Every wide add is split over two stages and every wide compare over two more, because one
  // add of about 50 bits fills a whole cycle at the slow corner. The region bounds are summed
  // without carries first, so they finish in the same stage as the request's own addresses.

  // Stage 1: granted request, byte offset, base and stride
  // Only register the grant here. The arbiter and the request select leave no room for an add
  // behind them, so each client's base and stride are looked up by epoch before the select.
  always_ff @(posedge clk_i) begin
    held_q[1] <= granted;
    offset_q <= wide_t'(granted.request.beat_addr) << ByteShift;
    base_q <= granted_base;
    stride_q <= granted_stride;
  end

  // Stage 2: burst shape, and both region bounds as beam times stride plus base, carry-free
  always_ff @(posedge clk_i) begin
    held_q[2] <= held_q[1];
    bad_shape_q[2] <= !burst_legal;
    address_half_q <= add_low('{sums: offset_q, carries: base_q});
    end_half_q <= add_low(
        compress(offset_q, base_q, wide_t'(held_q[1].request.beats) << ByteShift)
    );
    low_redundant_q <= compress(
        product.sums, product.carries, wide_t'(data_base_q[held_q[1].request.epoch])
    );
    high_redundant_q <= compress(
        product.sums, product.carries, base_end_q[held_q[1].request.epoch]
    );
  end

  // Stage 3: low halves of the bounds, high halves of the addresses
  always_ff @(posedge clk_i) begin
    held_q[3] <= held_q[2];
    bad_shape_q[3] <= bad_shape_q[2];
    address_q[3] <= add_high(address_half_q);
    end_address_q[3] <= add_high(end_half_q);
    low_half_q <= add_low(low_redundant_q);
    high_half_q <= add_low(high_redundant_q);
  end

  // Stage 4: high halves of the bounds
  always_ff @(posedge clk_i) begin
    held_q[4] <= held_q[3];
    bad_shape_q[4] <= bad_shape_q[3];
    address_q[4] <= address_q[3];
    end_address_q[4] <= end_address_q[3];
    low_q <= add_high(low_half_q);
    high_q <= add_high(high_half_q);
  end

  // Stage 5: compare the halves of both bounds
  always_ff @(posedge clk_i) begin
    held_q[5] <= held_q[4];
    bad_shape_q[5] <= bad_shape_q[4];
    address_q[5] <= address_q[4];
    below_q <= compare_halves(address_q[4], low_q);
    above_q <= compare_halves(high_q, end_address_q[4]);
    overflow_q <= end_address_q[4] > (wide_t'(1) << AxiAddrW);
  end

  // Stage 6: the verdict
  always_ff @(posedge clk_i) begin
    held_q[6] <= held_q[5];
    address_q[6] <= address_q[5];
    violation_q <= bad_shape_q[5] || overflow_q || (held_q[5].request.search && (less(
        below_q
    ) || less(
        above_q
    )));
  end

  // Regions start on 4 KB pages, so the page check on beat_addr holds on the bus
  assign region_offset = (data_base_q[issue_o.request.epoch] | beam_stride_q[issue_o.request.epoch])
      & AxiAddrW'(PageBytes - 1);

  // Issue with the verdict
  always_comb begin
    issue_o.request = held_q[IssueStages].request;
    issue_o.stale = held_q[IssueStages].stale;
    issue_o.address = address_q[IssueStages][AxiAddrW-1:0];
    issue_o.violation = violation_q;
  end

  assign issue_valid_o = valid_q[IssueStages];

  // Report a search request outside its region
  assign region_event_valid_o = issue_valid_o && issue_o.violation && issue_o.request.search;

  always_comb begin
    region_event_o.kind = ErrRegion;
    region_event_o.unit = UnitMem;
    region_event_o.beam = issue_o.request.beam;
    region_event_o.grain = issue_o.request.grain;
    region_event_o.detail =
        event_detail('0, RespOkay, issue_o.request.client, issue_o.request.level);
  end

  `NSP_ASSERT(RegionPageAligned, issue_valid_o && issue_o.request.search |-> region_offset == '0)
  `NSP_ASSERT(GrantOnlyEligible, (grant & ~eligible) == '0)
  `NSP_ASSERT(RingGrantSpaced, grant[ClientCand] |=> !ring_open [* RingInterval - 1])
  if (RingInterval < 2) begin : gen_interval_check
    $fatal(1, "RingInterval must be at least 2");
  end

  `NSP_ASSERT(NoGrantDuringInit, init_busy_i |-> grant == '0)
  `NSP_ASSERT_KNOWN(IssueValidKnown, issue_valid_o)
  `NSP_ASSERT_KNOWN(GrantKnown, grant)

endmodule
