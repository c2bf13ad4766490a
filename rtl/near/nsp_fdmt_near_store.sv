// Near history store

`include "nsp_assert.svh"

module nsp_fdmt_near_store #(
    parameter  int unsigned SampleDepth = 1024,
    localparam int unsigned SampleAddrW = $clog2(SampleDepth),
    localparam int unsigned CountAddrW  = SampleAddrW + 1,
    localparam int unsigned SampleWordW = 64,
    localparam int unsigned CountSlotW  = 9,
    localparam int unsigned PositionW   = 13
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic init_done_o,

    input  logic                   sample_req_i,
    input  logic                   sample_write_i,
    input  logic [SampleAddrW-1:0] sample_addr_i,
    input  logic [SampleWordW-1:0] sample_wdata_i,
    output logic                   sample_rvalid_o,
    output logic [SampleWordW-1:0] sample_rdata_o,
    output logic                   sample_rpoison_o,

    input  logic                  count_req_i,
    input  logic                  count_write_i,
    input  logic [CountAddrW-1:0] count_addr_i,
    input  logic [CountSlotW-1:0] count_wdata_i,
    output logic                  count_rvalid_o,
    output logic [CountSlotW-1:0] count_rdata_o,
    output logic                  count_rpoison_o,

    input  logic                   position_req_i,
    input  logic                   position_write_i,
    input  logic [SampleAddrW-1:0] position_addr_i,
    input  logic [  PositionW-1:0] position_wdata_i,
    output logic                   position_rvalid_o,
    output logic [  PositionW-1:0] position_rdata_o,
    output logic                   position_rpoison_o
);

  localparam int unsigned NumRams = 3;

  // The RAMs answer every functional access once initialized, so grants and the scrub port are unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumRams-1:0] init_done;
  logic [NumRams-1:0] gnt;
  logic [NumRams-1:0] scrub_gnt;
  logic [NumRams-1:0] error_valid;
  logic [NumRams-1:0] error_uncorrectable;
  logic [SampleAddrW-1:0] sample_error_addr;
  logic [CountAddrW-1:0] count_error_addr;
  logic [SampleAddrW-1:0] position_error_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sample_poison;

  assign init_done_o = &init_done;

  // Sample tails, four samples a word
  nsp_ecc_ram #(
      .DataW(SampleWordW),
      .Depth(SampleDepth)
  ) u_sample_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(init_done[0]),
      .req_i(sample_req_i),
      .write_i(sample_write_i),
      .addr_i(sample_addr_i),
      .wdata_i(sample_wdata_i),
      .gnt_o(gnt[0]),
      .rvalid_o(sample_rvalid_o),
      .rdata_o(sample_rdata_o),
      .rpoison_o(sample_poison),
      .scrub_req_i(1'b0),
      .scrub_addr_i('0),
      .scrub_gnt_o(scrub_gnt[0]),
      .error_valid_o(error_valid[0]),
      .error_uncorrectable_o(error_uncorrectable[0]),
      .error_addr_o(sample_error_addr)
  );

  // Count slots, two per tail word
  nsp_ecc_ram #(
      .DataW(CountSlotW),
      .Depth(2 * SampleDepth)
  ) u_count_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(init_done[1]),
      .req_i(count_req_i),
      .write_i(count_write_i),
      .addr_i(count_addr_i),
      .wdata_i(count_wdata_i),
      .gnt_o(gnt[1]),
      .rvalid_o(count_rvalid_o),
      .rdata_o(count_rdata_o),
      .rpoison_o(count_rpoison_o),
      .scrub_req_i(1'b0),
      .scrub_addr_i('0),
      .scrub_gnt_o(scrub_gnt[1]),
      .error_valid_o(error_valid[1]),
      .error_uncorrectable_o(error_uncorrectable[1]),
      .error_addr_o(count_error_addr)
  );

  // Write positions, one per tail
  nsp_ecc_ram #(
      .DataW(PositionW),
      .Depth(SampleDepth)
  ) u_position_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(init_done[2]),
      .req_i(position_req_i),
      .write_i(position_write_i),
      .addr_i(position_addr_i),
      .wdata_i(position_wdata_i),
      .gnt_o(gnt[2]),
      .rvalid_o(position_rvalid_o),
      .rdata_o(position_rdata_o),
      .rpoison_o(position_rpoison_o),
      .scrub_req_i(1'b0),
      .scrub_addr_i('0),
      .scrub_gnt_o(scrub_gnt[2]),
      .error_valid_o(error_valid[2]),
      .error_uncorrectable_o(error_uncorrectable[2]),
      .error_addr_o(position_error_addr)
  );

`ifndef SYNTHESIS
  // Poison one sample word on its next read. The testbench arms this through the simulator's
  // public access, because an uncorrectable word cannot be written through the RAM port.
  logic inject_armed;
  logic [SampleAddrW-1:0] inject_addr;
  logic [2:0] inject_pending;
  initial begin
    inject_armed = 1'b0;
    inject_addr  = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_pending <= '0;
    end else begin
      inject_pending <= {
        inject_pending[1:0],
        inject_armed && sample_req_i && !sample_write_i && sample_addr_i == inject_addr
      };
    end
  end

  assign sample_rpoison_o = sample_poison || inject_pending[2];
`else
  assign sample_rpoison_o = sample_poison;
`endif

  `NSP_ASSERT(SampleGranted, sample_req_i |-> gnt[0])
  `NSP_ASSERT(CountGranted, count_req_i |-> gnt[1])
  `NSP_ASSERT(PositionGranted, position_req_i |-> gnt[2])

endmodule
