// Memory request arbiter and region check

`include "nsp_assert.svh"

module nsp_mem_request
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
#(
    parameter int unsigned WeightW = 4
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

  typedef logic [WideW-1:0] wide_t;

  logic [NumClients-1:0] held_valid;
  logic [NumClients-1:0] held_ready;
  mem_held_t [NumClients-1:0] held;
  logic [NumClients-1:0] eligible;
  logic [NumClients-1:0] grant;
  mem_held_t granted;
  wide_t [NumClients-1:0] client_base;
  logic [NumClients-1:0][AxiAddrW-1:0] client_stride;
  wide_t granted_base;
  logic [AxiAddrW-1:0] granted_stride;

  logic [NumEpochs-1:0][AxiAddrW-1:0] data_base_q;
  logic [NumEpochs-1:0][AxiAddrW-1:0] beam_stride_q;
  wide_t [NumEpochs-1:0] base_end_q;
  logic [AxiAddrW-1:0] stride_q;

  logic [IssueStages:1] valid_q;
  mem_held_t [IssueStages:1] held_q;
  wide_t address_q[IssueStages:2];
  wide_t end_address_q[IssueStages:3];
  wide_t offset_q;
  wide_t base_q[2:1];
  wide_t end_offset_q;
  logic [IssueStages:2] bad_shape_q;
  wide_t pair_q[Partials/2];
  wide_t quad_q[Partials/4];
  wide_t product_q;
  wide_t region_base_q;
  wide_t region_end_q;
  wide_t low_q;
  wide_t high_q;
  logic outside_q;
  logic overflow_q;

  wide_t partial[Partials];
  logic [PageBeatW:0] page_end;
  logic burst_legal;
  logic [AxiAddrW-1:0] region_offset;

  // Hold each client request in a skid buffer
  for (genvar client = 0; client < NumClients; client++) begin : gen_client
    mem_held_t incoming;
    logic skid_ready;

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
        .in_valid_i(req_valid_i[client] && live_i),
        .in_ready_o(skid_ready),
        .in_data_i(incoming),
        .out_valid_o(held_valid[client]),
        .out_ready_i(held_ready[client]),
        .out_data_o(held[client])
    );

    assign req_ready_o[client] = skid_ready && live_i;

    assign eligible[client] = held_valid[client] && !init_busy_i
        && (held[client].request.write ? write_room_i[client] : read_room_i[client]);
    assign held_ready[client] = grant[client];

    // Look up the region of the request's own epoch
    assign client_base[client] = held[client].request.search ?
        wide_t'(data_base_q[held[client].request.epoch]) : '0;
    assign client_stride[client] = beam_stride_q[held[client].request.epoch];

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

  // Register the region configuration of every epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_base_q   <= '0;
      beam_stride_q <= '0;
      base_end_q    <= '0;
    end else begin
      data_base_q   <= data_base_i;
      beam_stride_q <= beam_stride_i;
      for (int unsigned epoch = 0; epoch < NumEpochs; epoch++) begin
        base_end_q[epoch] <= wide_t'(data_base_q[epoch]) + wide_t'(beam_stride_q[epoch]);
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

  // Stage 1: granted request, byte offset, base and stride
  // Only register the grant here. The arbiter and the request select leave no room for an add
  // behind them, so each client's base and stride are looked up by epoch before the select.
  always_ff @(posedge clk_i) begin
    held_q[1] <= granted;
    offset_q  <= wide_t'(granted.request.beat_addr) << ByteShift;
    base_q[1] <= granted_base;
    stride_q  <= granted_stride;
  end

  // Stage 2: byte address, burst end offset, burst shape and pairs
  always_ff @(posedge clk_i) begin
    held_q[2] <= held_q[1];
    bad_shape_q[2] <= !burst_legal;
    base_q[2] <= base_q[1];
    address_q[2] <= offset_q + base_q[1];
    end_offset_q <= offset_q + (wide_t'(held_q[1].request.beats) << ByteShift);
    for (int unsigned index = 0; index < Partials / 2; index++) begin
      pair_q[index] <= partial[2*index] + partial[2*index+1];
    end
  end

  // Stage 3: burst end address and quads
  always_ff @(posedge clk_i) begin
    held_q[3] <= held_q[2];
    bad_shape_q[3] <= bad_shape_q[2];
    address_q[3] <= address_q[2];
    end_address_q[3] <= end_offset_q + base_q[2];
    for (int unsigned index = 0; index < Partials / 4; index++) begin
      quad_q[index] <= pair_q[2*index] + pair_q[2*index+1];
    end
  end

  // Stage 4: region offset of the beam
  always_ff @(posedge clk_i) begin
    held_q[4] <= held_q[3];
    bad_shape_q[4] <= bad_shape_q[3];
    address_q[4] <= address_q[3];
    end_address_q[4] <= end_address_q[3];
    product_q <= quad_q[0] + quad_q[1];
    region_base_q <= wide_t'(data_base_q[held_q[3].request.epoch]);
    region_end_q <= base_end_q[held_q[3].request.epoch];
  end

  // Stage 5: region start and end side by side
  always_ff @(posedge clk_i) begin
    held_q[5] <= held_q[4];
    bad_shape_q[5] <= bad_shape_q[4];
    address_q[5] <= address_q[4];
    end_address_q[5] <= end_address_q[4];
    low_q <= region_base_q + product_q;
    high_q <= region_end_q + product_q;
  end

  // Stage 6: both bounds
  always_ff @(posedge clk_i) begin
    held_q[6] <= held_q[5];
    bad_shape_q[6] <= bad_shape_q[5];
    address_q[6] <= address_q[5];
    end_address_q[6] <= end_address_q[5];
    outside_q <= address_q[5] < low_q || end_address_q[5] > high_q;
    overflow_q <= end_address_q[5] > (wide_t'(1) << AxiAddrW);
  end

  // Regions start on 4 KB pages, so the page check on beat_addr holds on the bus
  assign region_offset = (data_base_q[issue_o.request.epoch] | beam_stride_q[issue_o.request.epoch])
      & AxiAddrW'(PageBytes - 1);

  // Issue with the verdict
  always_comb begin
    issue_o.request = held_q[IssueStages].request;
    issue_o.stale = held_q[IssueStages].stale;
    issue_o.address = address_q[IssueStages][AxiAddrW-1:0];
    issue_o.violation = bad_shape_q[IssueStages] || overflow_q
        || (held_q[IssueStages].request.search && outside_q);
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
  `NSP_ASSERT(NoGrantDuringInit, init_busy_i |-> grant == '0)
  `NSP_ASSERT_KNOWN(IssueValidKnown, issue_valid_o)
  `NSP_ASSERT_KNOWN(GrantKnown, grant)

endmodule
