// Novara-SPS top level

`include "nsp_assert.svh"

module nsp_top
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Packet input
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [AxisDataW-1:0] s_axis_tdata_i,
    input  logic                 s_axis_tlast_i,

    // Register access
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pslverr_o,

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
    input  logic                m_axi_rlast_i,

    // Trigger records
    output logic                trig_valid_o,
    input  logic                trig_ready_i,
    output logic [TriggerW-1:0] trig_data_o,

    // Interrupt
    output logic irq_o

);

  logic rst_n;

  // Applied configuration
  config_t configs[NumEpochs];
  logic [EpochW-1:0] epoch;
  logic [15:0] frame_grains;

  // Control unit side ports
  beam_reply_t beam_reply;
  logic plan_valid;
  plan_entry_t plan_data;
  logic plan_poison;
  logic mask_valid;
  logic [31:0] mask_data;
  counter_read_t counter_read;
  logic init;
  logic init_busy;
  logic error_ready;
  ring_config_t ring_config;
  logic ring_clear;
  fault_limits_t fault_limits;

  nsp_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // The units other than nsp_ctrl are not built yet. Their inputs to nsp_ctrl are tied to idle
  // values, every unit reports its RAMs initialized, and the ports they own stay quiet below.
  nsp_ctrl u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .pready_o(pready_o),
      .prdata_o(prdata_o),
      .pslverr_o(pslverr_o),
      .grain_i('0),
      .frame_tick_i(1'b0),
      .config_o(configs),
      .epoch_o(epoch),
      .frame_grains_o(frame_grains),
      .issue_i('0),
      .retire_i('0),
      .beam_query_i('0),
      .beam_reply_o(beam_reply),
      .plan_read_i('0),
      .plan_valid_o(plan_valid),
      .plan_data_o(plan_data),
      .plan_poison_o(plan_poison),
      .mask_read_i('0),
      .mask_valid_o(mask_valid),
      .mask_data_o(mask_data),
      .counter_read_o(counter_read),
      .counter_data_i('0),
      .init_o(init),
      .init_done_i(1'b1),
      .init_busy_o(init_busy),
      .error_valid_i(1'b0),
      .error_ready_o(error_ready),
      .error_i('0),
      .ring_config_o(ring_config),
      .ring_write_index_i('0),
      .ring_fault_i(1'b0),
      .ring_clear_o(ring_clear),
      .cand_overflow_i(1'b0),
      .fault_limits_o(fault_limits),
      .irq_o(irq_o)
  );

  // Packet input accepts nothing until ingest exists, and init_busy will gate its ready
  assign s_axis_tready_o = 1'b0;

  // External memory stays idle until nsp_mem exists
  assign m_axi_awvalid_o = 1'b0;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = '0;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = '0;
  assign m_axi_awburst_o = '0;
  assign m_axi_wvalid_o = 1'b0;
  assign m_axi_wdata_o = '0;
  assign m_axi_wstrb_o = '0;
  assign m_axi_wlast_o = 1'b0;
  assign m_axi_bready_o = 1'b0;
  assign m_axi_arvalid_o = 1'b0;
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = '0;
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_rready_o = 1'b0;

  // No trigger leaves until nsp_cand exists
  assign trig_valid_o = 1'b0;
  assign trig_data_o = '0;

  // Sink the signals whose consumers are not built yet
  logic unused;
  assign unused = ^{s_axis_tvalid_i, s_axis_tdata_i, s_axis_tlast_i, m_axi_awready_i,
                    m_axi_wready_i, m_axi_bvalid_i, m_axi_bid_i, m_axi_bresp_i, m_axi_arready_i,
                    m_axi_rvalid_i, m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i,
                    trig_ready_i, configs[0], configs[1], configs[2], configs[3], epoch,
                    frame_grains, beam_reply, plan_valid, plan_data, plan_poison, mask_valid,
                    mask_data, counter_read, init, error_ready, ring_config, ring_clear,
                    fault_limits};

  // Port quiet checks
  `NSP_ASSERT(PacketInputHeldDuringInit, init_busy |-> !s_axis_tready_o, clk_i, rst_n)
  `NSP_ASSERT(NoMemoryTraffic, !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_arvalid_o, clk_i,
              rst_n)
  `NSP_ASSERT(NoTrigger, !trig_valid_o, clk_i, rst_n)

endmodule
