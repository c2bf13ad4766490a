// Memory read tag pool and issue

`include "nsp_assert.svh"

module nsp_mem_read_issue
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Arbiter and issue stage
    input  logic       grant_read_i,
    input  logic       issue_valid_i,
    input  mem_issue_t issue_i,
    output logic       tag_room_o,
    output logic       address_room_o,

    // Read order entries to the reorder buffer
    output logic            order_push_o,
    output mem_client_e     order_client_o,
    output mem_read_order_t order_o,

    // Tags freed by the reorder buffer
    input logic            release_valid_i,
    input logic [TagW-1:0] release_tag_i,

    // Accepted read addresses
    output logic                      address_fire_o,
    output mem_client_e               address_client_o,
    output logic        [AxiLenW-1:0] address_len_o,

    // AXI read address
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o
);

  localparam int unsigned QueueLevelW = $clog2(AddressQueueDepth + 1);

  logic [ReadTags-1:0] free_q;
  logic [TagCountW-1:0] free_count_q;
  logic [TagW-1:0] next_tag;
  logic issue_read;
  logic issue_tagged;
  logic issue_poison;
  logic [ReadTags-1:0] allocate_mask;
  logic [ReadTags-1:0] release_mask;
  logic queue_ready;
  logic [QueueLevelW-1:0] queue_level;
  mem_read_address_t queue_in;
  mem_read_address_t queue_out;

  assign issue_read   = issue_valid_i && !issue_i.request.write;
  assign issue_tagged = issue_read && !issue_i.violation;
  assign issue_poison = issue_read && issue_i.violation;

  // Pick the lowest free tag
  always_comb begin
    next_tag = '0;
    for (int index = ReadTags - 1; index >= 0; index--) begin
      if (free_q[index]) begin
        next_tag = TagW'(index);
      end
    end
  end

  assign allocate_mask = issue_tagged ? (ReadTags'(1) << next_tag) : '0;
  assign release_mask  = release_valid_i ? (ReadTags'(1) << release_tag_i) : '0;

  // Track free tags; a grant reserves one and a poisoned issue returns it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      free_count_q <= TagCountW'(ReadTags);
    end else begin
      free_q <= (free_q & ~allocate_mask) | release_mask;
      free_count_q <= free_count_q - TagCountW'(grant_read_i) + TagCountW'(release_valid_i)
          + TagCountW'(issue_poison);
    end
  end

  assign tag_room_o = free_count_q != '0;
  assign address_room_o = queue_level < QueueLevelW'(AddressQueueDepth - IssueStages);

  // Queue the read address
  always_comb begin
    queue_in.client = issue_i.request.client;
    queue_in.tag = next_tag;
    queue_in.address = issue_i.address;
    queue_in.len = AxiLenW'(issue_i.request.beats - 1'b1);
  end

  nsp_fifo_sync #(
      .Width($bits(mem_read_address_t)),
      .Depth(AddressQueueDepth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue_tagged),
      .in_ready_o(queue_ready),
      .in_data_i(queue_in),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o(queue_out),
      .level_o(queue_level)
  );

  assign m_axi_arid_o = AxiIdW'(queue_out.tag);
  assign m_axi_araddr_o = queue_out.address;
  assign m_axi_arlen_o = queue_out.len;
  assign m_axi_arsize_o = 3'(ByteShift);
  assign m_axi_arburst_o = 2'b01;

  assign address_fire_o = m_axi_arvalid_o && m_axi_arready_i;
  assign address_client_o = queue_out.client;
  assign address_len_o = queue_out.len;

  // Enter the read in its client's order
  assign order_push_o = issue_read;
  assign order_client_o = issue_i.request.client;

  always_comb begin
    order_o.poison = issue_i.violation;
    order_o.tag = next_tag;
    order_o.beats = issue_i.request.beats;
    order_o.raw = issue_i.request.raw;
    order_o.search = issue_i.request.search;
    order_o.stale = issue_i.stale;
    order_o.beam = issue_i.request.beam;
    order_o.level = issue_i.request.level;
    order_o.grain = issue_i.request.grain;
  end

  `NSP_ASSERT(TagAvailableAtIssue, issue_tagged |-> free_q != '0)
  `NSP_ASSERT(QueueNeverFull, issue_tagged |-> queue_ready)
  `NSP_ASSERT(ReleaseOnlyBusyTag, release_valid_i |-> !free_q[release_tag_i])
  `NSP_ASSERT(ReserveOnlyWithRoom, grant_read_i |-> free_count_q != '0)
  `NSP_ASSERT(FreeCountBounded, free_count_q <= TagCountW'(ReadTags))
  `NSP_ASSERT(AddressHeldUntilReady,
              m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(queue_out))
  `NSP_ASSERT_KNOWN(ArValidKnown, m_axi_arvalid_o)


  // Fill the tag pool
  `NSP_COVER(CoverAllTagsInUse, free_count_q == '0)

endmodule
