// Far stage buffer bank

`include "nsp_assert.svh"

module nsp_fdmt_far_row_ram
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        init_i,
    output logic                        init_done_o,
    input  logic                        req_i,
    input  logic                        write_i,
    input  logic      [BufferAddrW-1:0] addr_i,
    input  row_word_t                   wdata_i,
    output logic                        rvalid_o,
    output row_word_t                   rdata_o,
    output logic                        rpoison_o,
    input  logic                        scrub_req_i,
    input  logic      [BufferAddrW-1:0] scrub_addr_i,
    output logic                        scrub_gnt_o,
    output logic                        error_valid_o,
    output logic                        error_uncorrectable_o,
    output logic      [BufferAddrW-1:0] error_addr_o
);

  localparam int unsigned Parts = 3;
  localparam int unsigned HalfW = GrainSamples / 2 * RowSampleW;

  logic [ Parts-1:0] init_done;
  logic [ Parts-1:0] rvalid;
  logic [ Parts-1:0] rpoison;
  logic [ Parts-1:0] error_valid;
  logic [ Parts-1:0] error_uncorrectable;
  logic [ Parts-1:0] scrub_gnt;
  logic [ HalfW-1:0] low_samples;
  logic [ HalfW-1:0] high_samples;
  logic [CountW-1:0] count;

  // Store samples 0 to 3
  nsp_ecc_ram #(
      .DataW(HalfW),
      .Depth(BufferDepth)
  ) u_low (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_i               (init_i),
      .init_done_o          (init_done[0]),
      .req_i                (req_i),
      .write_i              (write_i),
      .addr_i               (addr_i),
      .wdata_i              (wdata_i.sample[3:0]),
      .gnt_o                (),
      .rvalid_o             (rvalid[0]),
      .rdata_o              (low_samples),
      .rpoison_o            (rpoison[0]),
      .scrub_req_i          (scrub_req_i),
      .scrub_addr_i         (scrub_addr_i),
      .scrub_gnt_o          (scrub_gnt[0]),
      .error_valid_o        (error_valid[0]),
      .error_uncorrectable_o(error_uncorrectable[0]),
      .error_addr_o         (error_addr_o)
  );

  // Store samples 4 to 7
  nsp_ecc_ram #(
      .DataW(HalfW),
      .Depth(BufferDepth)
  ) u_high (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_i               (init_i),
      .init_done_o          (init_done[1]),
      .req_i                (req_i),
      .write_i              (write_i),
      .addr_i               (addr_i),
      .wdata_i              (wdata_i.sample[7:4]),
      .gnt_o                (),
      .rvalid_o             (rvalid[1]),
      .rdata_o              (high_samples),
      .rpoison_o            (rpoison[1]),
      .scrub_req_i          (scrub_req_i),
      .scrub_addr_i         (scrub_addr_i),
      .scrub_gnt_o          (scrub_gnt[1]),
      .error_valid_o        (error_valid[1]),
      .error_uncorrectable_o(error_uncorrectable[1]),
      .error_addr_o         ()
  );

  // Store the count
  nsp_ecc_ram #(
      .DataW(CountW),
      .Depth(BufferDepth)
  ) u_count (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_i               (init_i),
      .init_done_o          (init_done[2]),
      .req_i                (req_i),
      .write_i              (write_i),
      .addr_i               (addr_i),
      .wdata_i              (wdata_i.count),
      .gnt_o                (),
      .rvalid_o             (rvalid[2]),
      .rdata_o              (count),
      .rpoison_o            (rpoison[2]),
      .scrub_req_i          (scrub_req_i),
      .scrub_addr_i         (scrub_addr_i),
      .scrub_gnt_o          (scrub_gnt[2]),
      .error_valid_o        (error_valid[2]),
      .error_uncorrectable_o(error_uncorrectable[2]),
      .error_addr_o         ()
  );

  assign init_done_o = &init_done;
  assign rvalid_o = rvalid[0];
  assign rpoison_o = |rpoison;
  assign rdata_o.sample = {high_samples, low_samples};
  assign rdata_o.count = count;
  assign scrub_gnt_o = scrub_gnt[0];
  assign error_valid_o = |error_valid;
  assign error_uncorrectable_o = |(error_valid & error_uncorrectable);

  `NSP_ASSERT(PartsInStep, rvalid_o |-> &rvalid)
  `NSP_ASSERT(ScrubPartsInStep, scrub_gnt == '0 || &scrub_gnt)
  `NSP_ASSERT(NoAccessDuringInit, req_i |-> init_done_o)

endmodule
