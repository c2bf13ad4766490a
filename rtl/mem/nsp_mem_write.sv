// Memory write path

`include "nsp_assert.svh"

module nsp_mem_write
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // Issue stage
    input  logic       issue_valid_i,
    // The issue record's the stale flag is not used here.
    // verilator lint_off UNUSEDSIGNAL
    input  mem_issue_t issue_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       address_room_o,
    output logic       order_room_o,

    // Client write data
    input  logic       [NumClients-1:0] write_valid_i,
    output logic       [NumClients-1:0] write_ready_o,
    input  mem_write_t [NumClients-1:0] write_i,

    // Accepted addresses and beats
    output logic        address_fire_o,
    output mem_client_e address_client_o,
    output logic        beat_fire_o,
    output mem_client_e beat_client_o,

    // AXI write address
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,

    // AXI write data
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o
);

  localparam int unsigned AddressLevelW = $clog2(AddressQueueDepth + 1);
  localparam int unsigned OrderLevelW = $clog2(WriteOrderDepth + 1);

  typedef struct packed {
    mem_client_e         client;
    logic                last;
    logic [AxiDataW-1:0] data;
  } bus_beat_t;

  logic issue_write;
  logic address_ready;
  logic order_ready;
  logic [AddressLevelW-1:0] address_level;
  logic [OrderLevelW-1:0] order_level;
  mem_write_address_t address_in;
  mem_write_address_t address_out;
  mem_write_order_t order_in;
  mem_write_order_t head;
  logic head_valid;
  logic head_pop;

  logic [NumClients-1:0] held_valid;
  logic [NumClients-1:0] held_ready;
  mem_write_t [NumClients-1:0] held;
  mem_write_t selected;
  logic selected_valid;
  logic [BeatIndexW-1:0] index_q;
  logic head_last;
  logic take;

  logic stage_valid_q;
  logic stage_drop_q;
  logic stage_encode_q;
  logic stage_last_q;
  mem_client_e stage_client_q;
  logic [AxiDataW-1:0] stage_data_q;
  logic stage_free;
  logic [AxiDataW-1:0] encoded;
  logic bus_ready;
  bus_beat_t bus_in;
  bus_beat_t bus_out;

  assign issue_write = issue_valid_i && issue_i.request.write;

  // Queue the write address of every issued write
  always_comb begin
    address_in.client = issue_i.request.client;
    address_in.address = issue_i.address;
    address_in.len = AxiLenW'(issue_i.request.beats - 1'b1);
  end

  nsp_fifo_sync #(
      .Width($bits(mem_write_address_t)),
      .Depth(AddressQueueDepth)
  ) u_address (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue_write && !issue_i.violation),
      .in_ready_o(address_ready),
      .in_data_i(address_in),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o(address_out),
      .level_o(address_level)
  );

  // Give each client its own write ID, so its writes complete in order
  assign m_axi_awid_o = AxiIdW'(address_out.client);
  assign m_axi_awaddr_o = address_out.address;
  assign m_axi_awlen_o = address_out.len;
  assign m_axi_awsize_o = 3'(ByteShift);
  assign m_axi_awburst_o = 2'b01;
  assign address_fire_o = m_axi_awvalid_o && m_axi_awready_i;
  assign address_client_o = address_out.client;
  assign address_room_o = address_level < AddressLevelW'(AddressQueueDepth - IssueStages);

  // Queue every write, dropped ones included, so their data are consumed in order
  always_comb begin
    order_in.client = issue_i.request.client;
    order_in.beats  = issue_i.request.beats;
    order_in.encode = !issue_i.request.raw;
    order_in.drop   = issue_i.violation;
  end

  nsp_fifo_sync #(
      .Width($bits(mem_write_order_t)),
      .Depth(WriteOrderDepth)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue_write),
      .in_ready_o(order_ready),
      .in_data_i(order_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o(head),
      .level_o(order_level)
  );

  assign order_room_o = order_level < OrderLevelW'(WriteOrderDepth - IssueStages);

  // Hold client data beats
  for (genvar client = 0; client < NumClients; client++) begin : gen_client
    logic skid_valid;
    logic skid_ready;
    logic ready_d;
    logic ready_q;

    nsp_skid_buffer #(
        .Width($bits(mem_write_t))
    ) u_skid (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(skid_valid),
        .in_ready_o(skid_ready),
        .in_data_i(write_i[client]),
        .out_valid_o(held_valid[client]),
        .out_ready_i(held_ready[client]),
        .out_data_o(held[client])
    );

    assign skid_valid = write_valid_i[client] && live_i;
    assign held_ready[client] = take && head.client == mem_client_e'(client);

    // Register the skid buffer's next ready for the port
    // The skid's own ready drives the selects of all 513 held bits, a tree too deep for the unit's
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

    assign write_ready_o[client] = ready_q;

    `NSP_ASSERT(ReadyMatchesSkid, write_ready_o[client] == (skid_ready && live_i))

    `NSP_ASSERT(WriteHeld,
                write_valid_i[client] && !write_ready_o[client] && live_i
                |=> write_valid_i[client] && $stable(
                    write_i[client]
                ))
  end

  // Take the next beat of the head write from its client
  always_comb begin
    selected = '0;
    selected_valid = 1'b0;
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (head.client == mem_client_e'(client)) begin
        selected = held[client];
        selected_valid = held_valid[client];
      end
    end
  end

  assign stage_free = !stage_valid_q || stage_drop_q || bus_ready;
  assign take = head_valid && selected_valid && stage_free;
  assign head_last = index_q == BeatIndexW'(head.beats - 1'b1);
  assign head_pop = take && head_last;

  // Count beats within the head write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (head_pop) begin
      index_q <= '0;
    end else if (take) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Register the beat ahead of the encoder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (take) begin
      stage_valid_q <= 1'b1;
    end else if (stage_free) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage_drop_q   <= head.drop;
      stage_encode_q <= head.encode;
      stage_last_q   <= head_last;
      stage_client_q <= head.client;
      stage_data_q   <= selected.data;
    end
  end

  // Add check bytes to a search beat
  nsp_beat_encode u_encode (
      .data_i(stage_data_q[BeatDataW-1:0]),
      .beat_o(encoded)
  );

  assign bus_in.client = stage_client_q;
  assign bus_in.last   = stage_last_q;
  assign bus_in.data   = stage_encode_q ? encoded : stage_data_q;

  nsp_skid_buffer #(
      .Width($bits(bus_beat_t))
  ) u_bus (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(stage_valid_q && !stage_drop_q),
      .in_ready_o(bus_ready),
      .in_data_i(bus_in),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o(bus_out)
  );

  assign m_axi_wdata_o = bus_out.data;
  assign m_axi_wlast_o = bus_out.last;
  assign m_axi_wstrb_o = '1;
  assign beat_fire_o   = m_axi_wvalid_o && m_axi_wready_i;
  assign beat_client_o = bus_out.client;

  `NSP_ASSERT(AddressNeverFull, issue_write && !issue_i.violation |-> address_ready)
  `NSP_ASSERT(OrderNeverFull, issue_write |-> order_ready)
  `NSP_ASSERT(ClientLastMatches, take |-> selected.last == head_last)
  `NSP_ASSERT(AwHeldUntilReady, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                                (address_out))
  `NSP_ASSERT(WHeldUntilReady, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                               (bus_out))
  `NSP_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o)
  `NSP_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o)

endmodule
