// External memory port

`include "nsp_assert.svh"

module nsp_mem
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
#(
    parameter int unsigned WeightW = 4,
    parameter int unsigned FarWeight = 4,
    parameter int unsigned BoxcarWeight = 3,
    parameter int unsigned CandWeight = 1,
    parameter int unsigned RingInterval = 256
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input config_t [NumEpochs-1:0] configs_i,
    input logic                    init_busy_i,

    // Client requests
    input  logic         [NumClients-1:0] req_valid_i,
    output logic         [NumClients-1:0] req_ready_o,
    input  mem_request_t [NumClients-1:0] req_i,

    // Client write data
    input  logic       [NumClients-1:0] write_valid_i,
    output logic       [NumClients-1:0] write_ready_o,
    input  mem_write_t [NumClients-1:0] write_i,

    // Client read data
    output logic      [NumClients-1:0] read_valid_o,
    input  logic      [NumClients-1:0] read_ready_i,
    output mem_read_t [NumClients-1:0] read_o,

    // Client write responses
    output logic                [NumClients-1:0] response_valid_o,
    output mem_write_response_t [NumClients-1:0] response_o,

    // Error events
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o,

    // Traffic counters
    output mem_stats_t [NumClients-1:0] stats_o,

    // External memory write address
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,

    // External memory write data
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,

    // External memory write response
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,

    // External memory read address
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,

    // External memory read data
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i
);

  logic live_q;

  // Only the region fields of the configuration reach this unit.
  // verilator lint_off UNUSEDSIGNAL
  config_t [NumEpochs-1:0] unused_configs;
  assign unused_configs = configs_i;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumEpochs-1:0][AxiAddrW-1:0] data_base;
  logic [NumEpochs-1:0][AxiAddrW-1:0] beam_stride;
  logic [NumClients-1:0][WeightW-1:0] weight;

  logic grant_read;
  logic issue_valid;
  mem_issue_t issue;
  logic [NumClients-1:0] read_room;
  logic [NumClients-1:0] write_room;

  logic tag_room;
  logic read_address_room;
  logic read_order_push;
  mem_client_e read_order_client;
  mem_read_order_t read_order;
  logic [NumClients-1:0] read_order_room;
  logic release_valid;
  logic [TagW-1:0] release_tag;

  logic write_address_room;
  logic write_order_room;
  logic [NumClients-1:0] response_order_room;

  logic region_event_valid;
  error_event_t region_event;
  logic region_room;
  logic read_event_valid;
  error_event_t read_event;
  logic read_event_room;
  logic write_event_valid;
  logic write_event_ready;
  error_event_t write_event;

  logic read_address_fire_bus;
  mem_client_e read_address_client_bus;
  logic [AxiLenW-1:0] read_address_len_bus;
  logic write_address_fire_bus;
  mem_client_e write_address_client_bus;
  logic write_beat_fire_bus;
  mem_client_e write_beat_client_bus;
  logic read_address_fire;
  mem_client_e read_address_client;
  logic [AxiLenW-1:0] read_address_len;
  logic write_address_fire;
  mem_client_e write_address_client;
  logic write_beat_fire;
  mem_client_e write_beat_client;
  mem_stats_t [NumClients-1:0] stats_d;
  mem_stats_t [NumClients-1:0] stats_q;
  mem_stats_t [NumClients-1:0] stats_inverted_q;

  // Hold every port closed in the first cycle out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Gather the regions of every epoch
  for (genvar epoch = 0; epoch < NumEpochs; epoch++) begin : gen_region
    assign data_base[epoch]   = configs_i[epoch].data_base;
    assign beam_stride[epoch] = configs_i[epoch].beam_stride;
  end

  // Weigh the clients
  assign weight[ClientFar] = WeightW'(FarWeight);
  assign weight[ClientBoxcar] = WeightW'(BoxcarWeight);
  assign weight[ClientCand] = WeightW'(CandWeight);

  // Grant a client only when every queue behind the issue stage has room
  for (genvar client = 0; client < NumClients; client++) begin : gen_room
    assign read_room[client] = tag_room && read_address_room && read_order_room[client]
        && region_room;
    assign write_room[client] = write_address_room && write_order_room
        && response_order_room[client] && region_room;
  end

  nsp_mem_request #(
      .WeightW     (WeightW),
      .RingInterval(RingInterval)
  ) u_request (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .live_i(live_q),
      .init_busy_i(init_busy_i),
      .data_base_i(data_base),
      .beam_stride_i(beam_stride),
      .weight_i(weight),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i(req_i),
      .read_room_i(read_room),
      .write_room_i(write_room),
      .grant_read_o(grant_read),
      .issue_valid_o(issue_valid),
      .issue_o(issue),
      .region_event_valid_o(region_event_valid),
      .region_event_o(region_event)
  );

  nsp_mem_read_issue u_read_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .grant_read_i(grant_read),
      .issue_valid_i(issue_valid),
      .issue_i(issue),
      .tag_room_o(tag_room),
      .address_room_o(read_address_room),
      .order_push_o(read_order_push),
      .order_client_o(read_order_client),
      .order_o(read_order),
      .release_valid_i(release_valid),
      .release_tag_i(release_tag),
      .address_fire_o(read_address_fire_bus),
      .address_client_o(read_address_client_bus),
      .address_len_o(read_address_len_bus),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o)
  );

  nsp_mem_reorder u_reorder (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .live_i(live_q),
      .order_push_i(read_order_push),
      .order_client_i(read_order_client),
      .order_i(read_order),
      .order_room_o(read_order_room),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .release_valid_o(release_valid),
      .release_tag_o(release_tag),
      .read_valid_o(read_valid_o),
      .read_ready_i(read_ready_i),
      .read_o(read_o),
      .event_room_i(read_event_room),
      .event_valid_o(read_event_valid),
      .event_o(read_event)
  );

  nsp_mem_write u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .live_i(live_q),
      .issue_valid_i(issue_valid),
      .issue_i(issue),
      .address_room_o(write_address_room),
      .order_room_o(write_order_room),
      .write_valid_i(write_valid_i),
      .write_ready_o(write_ready_o),
      .write_i(write_i),
      .address_fire_o(write_address_fire_bus),
      .address_client_o(write_address_client_bus),
      .beat_fire_o(write_beat_fire_bus),
      .beat_client_o(write_beat_client_bus),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o)
  );

  nsp_mem_response u_response (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .live_i(live_q),
      .issue_valid_i(issue_valid),
      .issue_i(issue),
      .order_room_o(response_order_room),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .response_valid_o(response_valid_o),
      .response_o(response_o),
      .event_ready_i(write_event_ready),
      .event_valid_o(write_event_valid),
      .event_o(write_event)
  );

  nsp_mem_events u_events (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .region_valid_i(region_event_valid),
      .region_i(region_event),
      .region_room_o(region_room),
      .read_valid_i(read_event_valid),
      .read_i(read_event),
      .read_room_o(read_event_room),
      .write_valid_i(write_event_valid),
      .write_ready_o(write_event_ready),
      .write_i(write_event),
      .error_valid_o(error_valid_o),
      .error_ready_i(error_ready_i),
      .error_o(error_o)
  );

  // Register the bus handshakes before counting
  // The counters take the handshakes a cycle late, because an AXI ready at the port leaves too
  // little of the cycle for the client decode and a wide add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_address_fire <= 1'b0;
      write_address_fire <= 1'b0;
      write_beat_fire <= 1'b0;
    end else begin
      read_address_fire <= read_address_fire_bus;
      write_address_fire <= write_address_fire_bus;
      write_beat_fire <= write_beat_fire_bus;
    end
  end

  always_ff @(posedge clk_i) begin
    read_address_client <= read_address_client_bus;
    read_address_len <= read_address_len_bus;
    write_address_client <= write_address_client_bus;
    write_beat_client <= write_beat_client_bus;
  end

  // Count transactions and beats on the bus
  always_comb begin
    stats_d = stats_q;
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (read_address_fire && read_address_client == mem_client_e'(client)) begin
        stats_d[client].read_transactions = stats_q[client].read_transactions + 1'b1;
        stats_d[client].read_beats = stats_q[client].read_beats + StatW'(read_address_len) + 1'b1;
      end
      if (write_address_fire && write_address_client == mem_client_e'(client)) begin
        stats_d[client].write_transactions = stats_q[client].write_transactions + 1'b1;
      end
      if (write_beat_fire && write_beat_client == mem_client_e'(client)) begin
        stats_d[client].write_beats = stats_q[client].write_beats + 1'b1;
      end
    end
  end

  // Keep a copy of the counters for the port
  // The counters' own flops also drive their adders, a load too large for the unit's output
  // budget. The copy is held inverted, so that synthesis does not merge it with the counters.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_q <= '0;
      stats_inverted_q <= '1;
    end else begin
      stats_q <= stats_d;
      stats_inverted_q <= ~stats_d;
    end
  end

  assign stats_o = ~stats_inverted_q;

  // The assertions' disable iff reads the asynchronous reset as a plain signal.
  // verilator lint_off SYNCASYNCNET
  // Every memory error covers the grain of its request
  assign error_span_o = '0;

  `NSP_ASSERT(ReadyHighOutOfReset, live_q |-> m_axi_rready_o)
  `NSP_ASSERT(
      ClosedInFirstCycle,
      !live_q |-> req_ready_o == '0 && write_ready_o == '0 && !m_axi_rready_o && !m_axi_bready_o)
  `NSP_ASSERT_KNOWN(ErrorValidKnown, error_valid_o)
  `NSP_ASSERT_KNOWN(ReadValidKnown, read_valid_o)
  `NSP_ASSERT_KNOWN(ResponseValidKnown, response_valid_o)
  `NSP_ASSERT(StatsCopyMatches, stats_o == stats_q)
  // verilator lint_on SYNCASYNCNET


  // Every response code on both channels
  `NSP_COVER(CoverReadOkay, m_axi_rvalid_i && m_axi_rready_o && m_axi_rresp_i == 2'b00)
  `NSP_COVER(CoverReadSlverr, m_axi_rvalid_i && m_axi_rready_o && m_axi_rresp_i == 2'b10)
  `NSP_COVER(CoverReadDecerr, m_axi_rvalid_i && m_axi_rready_o && m_axi_rresp_i == 2'b11)
  `NSP_COVER(CoverWriteOkay, m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i == 2'b00)
  `NSP_COVER(CoverWriteSlverr, m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i == 2'b10)
  `NSP_COVER(CoverWriteDecerr, m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i == 2'b11)

endmodule
