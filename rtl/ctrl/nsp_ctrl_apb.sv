// Control APB slave

`include "nsp_assert.svh"

module nsp_ctrl_apb
  import nsp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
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

    // Register access
    output logic                  request_valid_o,
    output logic                  request_write_o,
    output logic [  ApbAddrW-1:0] request_addr_o,
    output logic [  ApbDataW-1:0] request_wdata_o,
    output logic [ApbDataW/8-1:0] request_strb_o,
    input  logic                  response_valid_i,
    input  logic [  ApbDataW-1:0] response_rdata_i,
    input  logic                  response_error_i
);

  logic busy_q;
  logic start;
  logic request_valid_q;
  logic request_write_q;
  logic [ApbAddrW-1:0] request_addr_q;
  logic [ApbDataW-1:0] request_wdata_q;
  logic [ApbDataW/8-1:0] request_strb_q;
  logic ready_q;
  logic error_q;
  logic [ApbDataW-1:0] rdata_q;

  // Protection attributes are not checked
  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // Capture the access phase
  assign start = psel_i && penable_i && !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= start;
      if (start) begin
        busy_q <= 1'b1;
      end else if (ready_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_write_q <= 1'b0;
      request_addr_q  <= '0;
      request_wdata_q <= '0;
      request_strb_q  <= '0;
    end else if (start) begin
      request_write_q <= pwrite_i;
      request_addr_q  <= paddr_i;
      request_wdata_q <= pwdata_i;
      request_strb_q  <= pstrb_i;
    end
  end

  assign request_valid_o = request_valid_q;
  assign request_write_o = request_write_q;
  assign request_addr_o  = request_addr_q;
  assign request_wdata_o = request_wdata_q;
  assign request_strb_o  = request_strb_q;

  // Register the response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= response_valid_i;
      if (response_valid_i) begin
        error_q <= response_error_i;
        rdata_q <= response_rdata_i;
      end else begin
        error_q <= 1'b0;
        rdata_q <= '0;
      end
    end
  end

  assign pready_o  = ready_q;
  assign pslverr_o = error_q;
  assign prdata_o  = rdata_q;

  // Protocol checks
  `NSP_ASSERT(PenableNeedsPsel, penable_i |-> psel_i)
  `NSP_ASSERT(AccessHeldUntilReady,
              psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(paddr_i)
              && $stable(pwrite_i) && $stable(pwdata_i))
  `NSP_ASSERT(OneResponsePerRequest, response_valid_i |-> busy_q && !ready_q)
  `NSP_ASSERT(ReadyOnlyInAccess, pready_o |-> busy_q)
  `NSP_ASSERT(RequestWhileBusy, request_valid_q |-> busy_q)
  `NSP_ASSERT_KNOWN(ReadyKnown, pready_o)

endmodule
