// Read tag pool checker

`include "nsp_check.svh"

// Mirror the tags in use and check that none is handed out twice
module nsp_mem_read_issue_check
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         grant_read_i,
    input logic                         issue_valid_i,
    input mem_issue_t                   issue_i,
    input logic                         tag_room_o,
    input logic                         address_room_o,
    input logic                         order_push_o,
    input mem_read_order_t              order_o,
    input logic                         release_valid_i,
    input logic            [  TagW-1:0] release_tag_i,
    input logic                         m_axi_arvalid_o,
    input logic                         m_axi_arready_i,
    input logic            [AxiIdW-1:0] m_axi_arid_o
);

  localparam int unsigned ReservedW = TagCountW + 1;

  // The proof keeps at most four reads in flight, so the pool hands out only its four lowest tags
  localparam int unsigned ProofTags = 4;

  `NSP_CHECK_START

  logic issue_read;
  logic address_fire;
  logic [TagW-1:0] address_tag;
  logic [ReadTags-1:0] busy_q;
  logic [ReadTags-1:0] sent_q;
  logic [ReservedW-1:0] busy_count_q;
  logic [ReservedW-1:0] reserved_q;

  assign issue_read   = issue_valid_i && !issue_i.request.write;
  assign address_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign address_tag  = TagW'(m_axi_arid_o);

  // Grant the way the arbiter does, and release the way the reorder buffer does
  `NSP_CHECK_ASSUME(GrantWithRoom, grant_read_i, tag_room_o && address_room_o)
  `NSP_CHECK_ASSUME(GrantFewTags, grant_read_i, 32'(busy_count_q) + 32'(reserved_q) < ProofTags)
  `NSP_CHECK_ASSUME(IssueGranted, issue_read, reserved_q != '0)
  `NSP_CHECK_ASSUME(ReleaseAfterAddress, release_valid_i,
                    busy_q[release_tag_i] && sent_q[release_tag_i])

  // Count reads granted and not yet issued, and tags in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q   <= '0;
      busy_count_q <= '0;
    end else begin
      reserved_q <= reserved_q + ReservedW'(grant_read_i) - ReservedW'(issue_read);
      busy_count_q <= busy_count_q + ReservedW'(order_push_o && !order_o.poison)
          - ReservedW'(release_valid_i);
    end
  end

  // Mirror the tags in use and those whose address has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      sent_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < ReadTags; tag++) begin
        if (order_push_o && !order_o.poison && order_o.tag == TagW'(tag)) begin
          busy_q[tag] <= 1'b1;
          sent_q[tag] <= 1'b0;
        end else if (release_valid_i && release_tag_i == TagW'(tag)) begin
          busy_q[tag] <= 1'b0;
          sent_q[tag] <= 1'b0;
        end else if (address_fire && address_tag == TagW'(tag)) begin
          sent_q[tag] <= 1'b1;
        end
      end
    end
  end

  // Each tag goes out once, and only after its order entry
  `NSP_CHECK(TagFreeAtIssue, order_push_o && !order_o.poison, !busy_q[order_o.tag])
  `NSP_CHECK(AddressOnceForBusyTag, address_fire, busy_q[address_tag] && !sent_q[address_tag])

endmodule

bind nsp_mem_read_issue nsp_mem_read_issue_check u_mem_read_issue_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .grant_read_i(grant_read_i),
    .issue_valid_i(issue_valid_i),
    .issue_i(issue_i),
    .tag_room_o(tag_room_o),
    .address_room_o(address_room_o),
    .order_push_o(order_push_o),
    .order_o(order_o),
    .release_valid_i(release_valid_i),
    .release_tag_i(release_tag_i),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_arid_o(m_axi_arid_o)
);
