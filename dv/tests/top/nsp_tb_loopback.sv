// Testbench loopback for component self-tests

// Every port is an input, so the scripted side and the component under test both drive
// their own signals with the names that nsp_top uses.
module nsp_tb_loopback
  import nsp_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,

  // Packet stream
  input logic                  s_axis_tvalid_i,
  input logic                  s_axis_tready_o,
  input logic [AxisDataW-1:0]  s_axis_tdata_i,
  input logic                  s_axis_tlast_i,

  // Memory write address
  input logic                  m_axi_awvalid_o,
  input logic                  m_axi_awready_i,
  input logic [AxiIdW-1:0]     m_axi_awid_o,
  input logic [AxiAddrW-1:0]   m_axi_awaddr_o,
  input logic [AxiLenW-1:0]    m_axi_awlen_o,
  input logic [2:0]            m_axi_awsize_o,
  input logic [1:0]            m_axi_awburst_o,

  // Memory write data
  input logic                  m_axi_wvalid_o,
  input logic                  m_axi_wready_i,
  input logic [AxiDataW-1:0]   m_axi_wdata_o,
  input logic [AxiStrbW-1:0]   m_axi_wstrb_o,
  input logic                  m_axi_wlast_o,

  // Memory write response
  input logic                  m_axi_bvalid_i,
  input logic                  m_axi_bready_o,
  input logic [AxiIdW-1:0]     m_axi_bid_i,
  input logic [1:0]            m_axi_bresp_i,

  // Memory read address
  input logic                  m_axi_arvalid_o,
  input logic                  m_axi_arready_i,
  input logic [AxiIdW-1:0]     m_axi_arid_o,
  input logic [AxiAddrW-1:0]   m_axi_araddr_o,
  input logic [AxiLenW-1:0]    m_axi_arlen_o,
  input logic [2:0]            m_axi_arsize_o,
  input logic [1:0]            m_axi_arburst_o,

  // Memory read data
  input logic                  m_axi_rvalid_i,
  input logic                  m_axi_rready_o,
  input logic [AxiIdW-1:0]     m_axi_rid_i,
  input logic [AxiDataW-1:0]   m_axi_rdata_i,
  input logic [1:0]            m_axi_rresp_i,
  input logic                  m_axi_rlast_i
);

endmodule
