// Far stage buffers

`include "nsp_assert.svh"

module nsp_fdmt_far_buffers
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   init_i,
    output logic                                                   init_done_o,
    // One port per buffer and bank
    input  logic         [Buffers-1:0][Banks-1:0]                  req_i,
    input  logic         [Buffers-1:0][Banks-1:0]                  write_i,
    input  logic         [Buffers-1:0][Banks-1:0][BufferAddrW-1:0] addr_i,
    input  row_word_t    [Buffers-1:0][Banks-1:0]                  wdata_i,
    output logic         [Buffers-1:0][Banks-1:0]                  rvalid_o,
    output row_word_t    [Buffers-1:0][Banks-1:0]                  rdata_o,
    output logic         [Buffers-1:0][Banks-1:0]                  rpoison_o,
    // Error events
    input  logic         [  BeamW-1:0]                             beam_i,
    input  logic         [ GrainW-1:0]                             grain_i,
    output logic                                                   hold_o,
    output logic                                                   error_valid_o,
    input  logic                                                   error_ready_i,
    output error_event_t                                           error_o
);

  logic [Buffers-1:0][Banks-1:0] ram_init_done;
  logic [Buffers-1:0][Banks-1:0] ram_error;
  logic [Buffers-1:0][Banks-1:0] ram_uncorrectable;
  logic [Buffers-1:0][Banks-1:0][BufferAddrW-1:0] ram_error_addr;

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : gen_buffer
    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
      nsp_fdmt_far_row_ram u_ram (
          .clk_i                (clk_i),
          .rst_ni               (rst_ni),
          .init_i               (init_i),
          .init_done_o          (ram_init_done[buffer][bank]),
          .req_i                (req_i[buffer][bank]),
          .write_i              (write_i[buffer][bank]),
          .addr_i               (addr_i[buffer][bank]),
          .wdata_i              (wdata_i[buffer][bank]),
          .rvalid_o             (rvalid_o[buffer][bank]),
          .rdata_o              (rdata_o[buffer][bank]),
          .rpoison_o            (rpoison_o[buffer][bank]),
          .error_valid_o        (ram_error[buffer][bank]),
          .error_uncorrectable_o(ram_uncorrectable[buffer][bank]),
          .error_addr_o         (ram_error_addr[buffer][bank])
      );
    end
  end

  assign init_done_o = &ram_init_done;

  // Stage buffer error events

  nsp_fdmt_far_errors u_errors (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beam_i             (beam_i),
      .grain_i            (grain_i),
      .ram_error_i        (ram_error),
      .ram_uncorrectable_i(ram_uncorrectable),
      .ram_error_addr_i   (ram_error_addr),
      .hold_o             (hold_o),
      .error_valid_o      (error_valid_o),
      .error_ready_i      (error_ready_i),
      .error_o            (error_o)
  );

  `NSP_ASSERT(NoAccessBeforeInit, |req_i |-> init_done_o)

endmodule
