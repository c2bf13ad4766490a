// Far stage buffers

`include "nsp_assert.svh"

module nsp_fdmt_far_buffers
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       init_i,
    output logic                                                       init_done_o,
    // One port per buffer and bank
    input  logic          [   Buffers-1:0][Banks-1:0]                  req_i,
    input  logic          [   Buffers-1:0][Banks-1:0]                  write_i,
    input  logic          [   Buffers-1:0][Banks-1:0][BufferAddrW-1:0] addr_i,
    input  row_word_t     [   Buffers-1:0][Banks-1:0]                  wdata_i,
    output logic          [   Buffers-1:0][Banks-1:0]                  rvalid_o,
    output row_word_t     [   Buffers-1:0][Banks-1:0]                  rdata_o,
    output logic          [   Buffers-1:0][Banks-1:0]                  rpoison_o,
    // Patrol scrub
    input  logic                                                       scrub_req_i,
    output scrub_answer_t                                              scrub_answer_o,
    // Error events
    input  logic          [     BeamW-1:0]                             beam_i,
    input  logic          [    GrainW-1:0]                             grain_i,
    input  logic                                                       item_i,
    input  logic          [EventSpanW-1:0]                             span_i,
    output logic                                                       hold_o,
    output logic                                                       error_valid_o,
    input  logic                                                       error_ready_i,
    output error_event_t                                               error_o,
    output logic          [EventSpanW-1:0]                             error_span_o
);

  logic [Buffers-1:0][Banks-1:0] ram_init_done;
  logic [Buffers-1:0][Banks-1:0] ram_error;
  logic [Buffers-1:0][Banks-1:0] ram_uncorrectable;
  logic [Buffers-1:0][Banks-1:0][BufferAddrW-1:0] ram_error_addr;
  logic [Buffers-1:0][Banks-1:0] read_error;
  logic [Buffers*Banks-1:0] scrub_req;
  logic [BufferAddrW-1:0] scrub_addr;
  logic [Buffers*Banks-1:0] scrub_gnt;
  logic [Buffers*Banks-1:0] scrub_error;
  logic [Buffers*Banks-1:0] scrub_uncorrectable;
  logic [Buffers*Banks-1:0][BufferAddrW-1:0] scrub_error_addr;
  logic scrub_room;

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
          .scrub_req_i          (scrub_req[buffer*Banks+bank]),
          .scrub_addr_i         (scrub_addr),
          .scrub_gnt_o          (scrub_gnt[buffer*Banks+bank]),
          .error_valid_o        (ram_error[buffer][bank]),
          .error_uncorrectable_o(ram_uncorrectable[buffer][bank]),
          .error_addr_o         (ram_error_addr[buffer][bank])
      );

      // Split read errors from scrub finds, which come without read data
      assign read_error[buffer][bank] = ram_error[buffer][bank] && rvalid_o[buffer][bank];
      assign scrub_error[buffer*Banks+bank] = ram_error[buffer][bank] && !rvalid_o[buffer][bank];
      assign scrub_uncorrectable[buffer*Banks+bank] = ram_uncorrectable[buffer][bank];
      assign scrub_error_addr[buffer*Banks+bank] = ram_error_addr[buffer][bank];
    end
  end

  assign init_done_o = &ram_init_done;

  // Walk every word of every stage buffer bank
  scrub_answer_t scrub_answer;
  nsp_scrub_walk #(
      .NumRams(Buffers * Banks),
      .Depth  (BufferDepth),
      .Spacing(4)
  ) u_scrub_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (scrub_req_i && !scrub_answer_o.gnt && init_done_o && scrub_room),
      .answer_o  (scrub_answer),
      .ram_req_o (scrub_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i (scrub_gnt)
  );

  // Register the scrub answer at the unit's edge, because the walk's grant depends on the
  // functional requests of the same cycle. The request is masked in the cycle of a registered
  // grant, which nsp_ctrl still holds, so every request is granted once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_answer_o <= '0;
    end else begin
      scrub_answer_o <= scrub_answer;
    end
  end

  // Stage buffer error events

  nsp_fdmt_far_errors u_errors (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .beam_i               (beam_i),
      .grain_i              (grain_i),
      .item_i               (item_i),
      .span_i               (span_i),
      .ram_read_i           (rvalid_o),
      .ram_error_i          (read_error),
      .ram_uncorrectable_i  (ram_uncorrectable),
      .ram_error_addr_i     (ram_error_addr),
      .scrub_error_i        (scrub_error),
      .scrub_uncorrectable_i(scrub_uncorrectable),
      .scrub_error_addr_i   (scrub_error_addr),
      .scrub_room_o         (scrub_room),
      .hold_o               (hold_o),
      .error_valid_o        (error_valid_o),
      .error_ready_i        (error_ready_i),
      .error_o              (error_o),
      .error_span_o         (error_span_o)
  );

  `NSP_ASSERT(NoAccessBeforeInit, |req_i |-> init_done_o)

endmodule
