// Novara-SPS top level

module nsp_top
  import nsp_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // Packet input
  input  logic                       s_axis_tvalid_i,
  output logic                       s_axis_tready_o,
  input  logic [AxisDataW-1:0]       s_axis_tdata_i,
  input  logic                       s_axis_tlast_i,

  // Register access
  input  logic                       psel_i,
  input  logic                       penable_i,
  input  logic                       pwrite_i,
  input  logic [ApbAddrW-1:0]        paddr_i,
  input  logic [ApbDataW-1:0]        pwdata_i,
  input  logic [ApbDataW/8-1:0]      pstrb_i,
  input  logic [2:0]                 pprot_i,
  output logic                       pready_o,
  output logic [ApbDataW-1:0]        prdata_o,
  output logic                       pslverr_o,

  // External memory write address
  output logic                       m_axi_awvalid_o,
  input  logic                       m_axi_awready_i,
  output logic [AxiIdW-1:0]          m_axi_awid_o,
  output logic [AxiAddrW-1:0]        m_axi_awaddr_o,
  output logic [AxiLenW-1:0]         m_axi_awlen_o,
  output logic [2:0]                 m_axi_awsize_o,
  output logic [1:0]                 m_axi_awburst_o,

  // External memory write data
  output logic                       m_axi_wvalid_o,
  input  logic                       m_axi_wready_i,
  output logic [AxiDataW-1:0]        m_axi_wdata_o,
  output logic [AxiStrbW-1:0]        m_axi_wstrb_o,
  output logic                       m_axi_wlast_o,

  // External memory write response
  input  logic                       m_axi_bvalid_i,
  output logic                       m_axi_bready_o,
  input  logic [AxiIdW-1:0]          m_axi_bid_i,
  input  logic [1:0]                 m_axi_bresp_i,

  // External memory read address
  output logic                       m_axi_arvalid_o,
  input  logic                       m_axi_arready_i,
  output logic [AxiIdW-1:0]          m_axi_arid_o,
  output logic [AxiAddrW-1:0]        m_axi_araddr_o,
  output logic [AxiLenW-1:0]         m_axi_arlen_o,
  output logic [2:0]                 m_axi_arsize_o,
  output logic [1:0]                 m_axi_arburst_o,

  // External memory read data
  input  logic                       m_axi_rvalid_i,
  output logic                       m_axi_rready_o,
  input  logic [AxiIdW-1:0]          m_axi_rid_i,
  input  logic [AxiDataW-1:0]        m_axi_rdata_i,
  input  logic [1:0]                 m_axi_rresp_i,
  input  logic                       m_axi_rlast_i,

  // Trigger records
  output logic                       trig_valid_o,
  input  logic                       trig_ready_i,
  output logic [TriggerW-1:0]        trig_data_o,

  // Interrupt
  output logic                       irq_o
);

endmodule
