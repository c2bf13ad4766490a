// Memory write response router

`include "nsp_assert.svh"

module nsp_mem_response
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // Issue stage
    input  logic                        issue_valid_i,
    // The issue record's the address and stale flag is not used here.
    // verilator lint_off UNUSEDSIGNAL
    input  mem_issue_t                  issue_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [NumClients-1:0] order_room_o,

    // AXI write response
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,

    // Client write responses
    output logic                [NumClients-1:0] response_valid_o,
    output mem_write_response_t [NumClients-1:0] response_o,

    // Write errors
    input  logic         event_ready_i,
    output logic         event_valid_o,
    output error_event_t event_o
);

  localparam int unsigned OrderLevelW = $clog2(ResponseOrderDepth + 1);
  localparam int unsigned ClientW = $bits(mem_client_e);
  localparam int unsigned BusDepth = NumClients * ResponseOrderDepth;
  localparam int unsigned BusLevelW = $clog2(BusDepth + 1);

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } bus_response_t;

  logic bus_ready;
  logic [BusLevelW-1:0] bus_level;
  logic bus_valid;
  bus_response_t bus_in;
  bus_response_t bus_out;
  mem_client_e bus_client;
  logic bus_error;
  logic need_event;
  logic take;

  logic [NumClients-1:0] head_valid;
  mem_response_order_t [NumClients-1:0] head;
  logic [NumClients-1:0] drop_pop;
  logic [NumClients-1:0] pop;
  mem_response_order_t bus_head;
  logic bus_head_valid;

  logic [NumClients-1:0] response_valid_q;
  mem_write_response_t [NumClients-1:0] response_q;

  // Register B
  assign bus_in.id   = m_axi_bid_i;
  assign bus_in.resp = m_axi_bresp_i;

  // Every B answers a write still in an order queue, so this queue can never overflow
  nsp_fifo_sync #(
      .Width($bits(bus_response_t)),
      .Depth(BusDepth)
  ) u_bus (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(m_axi_bvalid_i && live_i),
      .in_ready_o(bus_ready),
      .in_data_i(bus_in),
      .out_valid_o(bus_valid),
      .out_ready_i(take),
      .out_data_o(bus_out),
      .level_o(bus_level)
  );

  assign m_axi_bready_o = live_i;
  assign bus_client = mem_client_e'(bus_out.id[ClientW-1:0]);
  assign bus_error = bus_out.resp[1];

  // Keep each client's writes in issue order
  for (genvar client = 0; client < NumClients; client++) begin : gen_client
    mem_response_order_t entry;
    logic [OrderLevelW-1:0] order_level;
    logic order_ready;
    logic push;

    assign push = issue_valid_i && issue_i.request.write
        && issue_i.request.client == mem_client_e'(client);

    always_comb begin
      entry.drop   = issue_i.violation;
      entry.search = issue_i.request.search;
      entry.beam   = issue_i.request.beam;
      entry.level  = issue_i.request.level;
      entry.grain  = issue_i.request.grain;
    end

    nsp_fifo_sync #(
        .Width($bits(mem_response_order_t)),
        .Depth(ResponseOrderDepth)
    ) u_order (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(push),
        .in_ready_o(order_ready),
        .in_data_i(entry),
        .out_valid_o(head_valid[client]),
        .out_ready_i(pop[client]),
        .out_data_o(head[client]),
        .level_o(order_level)
    );

    assign order_room_o[client] = order_level < OrderLevelW'(ResponseOrderDepth - IssueStages);

    // Answer a dropped write as soon as it reaches the head
    assign drop_pop[client] = head_valid[client] && head[client].drop;
    assign pop[client] = drop_pop[client] || (take && bus_client == mem_client_e'(client));

    `NSP_ASSERT(OrderNeverFull, push |-> order_ready)
  end

  always_comb begin
    bus_head = '0;
    bus_head_valid = 1'b0;
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (bus_client == mem_client_e'(client)) begin
        bus_head = head[client];
        bus_head_valid = head_valid[client];
      end
    end
  end

  // Match B to the oldest write of its client
  assign need_event = bus_error && bus_head.search;
  assign take = bus_valid && bus_head_valid && !bus_head.drop && (!need_event || event_ready_i);

  // Register the responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q <= '0;
    end else begin
      response_valid_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      response_q[client].okay <= !drop_pop[client] && !bus_error;
    end
  end

  assign response_valid_o = response_valid_q;
  assign response_o = response_q;

  // Report a failed search write
  assign event_valid_o = take && need_event;

  always_comb begin
    event_o.kind   = ErrWriteResponse;
    event_o.unit   = UnitMem;
    event_o.beam   = bus_head.beam;
    event_o.grain  = bus_head.grain;
    event_o.detail = event_detail('0, bus_out.resp, bus_client, bus_head.level);
  end

  `NSP_ASSERT(BusNeverFull,
              m_axi_bvalid_i && m_axi_bready_o |-> bus_ready && bus_level < BusLevelW'(BusDepth))
  `NSP_ASSERT(ResponseIdIsClient, bus_valid |-> 32'(bus_out.id) < NumClients)
  `NSP_ASSERT(ResponseExpected, bus_valid |-> bus_head_valid)
  `NSP_ASSERT(OneSourcePerPop, (drop_pop & ~pop) == '0)
  `NSP_ASSERT_KNOWN(BreadyKnown, m_axi_bready_o)

endmodule
