// Far engine error queue

`include "nsp_assert.svh"

module nsp_fdmt_far_errors
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic         [  BeamW-1:0]                             beam_i,
    input  logic         [ GrainW-1:0]                             grain_i,
    // Stage buffer reports
    input  logic         [Buffers-1:0][Banks-1:0]                  ram_error_i,
    input  logic         [Buffers-1:0][Banks-1:0]                  ram_uncorrectable_i,
    input  logic         [Buffers-1:0][Banks-1:0][BufferAddrW-1:0] ram_error_addr_i,
    output logic                                                   hold_o,
    // Error events
    output logic                                                   error_valid_o,
    input  logic                                                   error_ready_i,
    output error_event_t                                           error_o
);

  localparam int unsigned ErrorDepth = 8;
  localparam int unsigned ErrorLevelW = $clog2(ErrorDepth + 1);
  localparam int unsigned ErrorsInFlight = 5;

  // The merge holds its reads while the queue could not take the errors of every read in flight,
  // so no detection is lost when the event port stalls.
  typedef struct packed {
    logic [Banks-1:0]                  valid;
    logic [Banks-1:0]                  uncorrectable;
    logic [Banks-1:0][BufferAddrW-1:0] addr;
    logic [BeamW-1:0]                  beam;
    logic [GrainW-1:0]                 grain;
  } error_pair_t;

  error_pair_t error_pair;
  error_pair_t error_head;
  logic error_push;
  logic error_room;
  logic error_head_valid;
  logic error_pop;
  logic [ErrorLevelW-1:0] error_level;
  logic [Banks-1:0] error_sent_q;
  logic [Banks-1:0] error_left;
  logic error_bank;

  // Collect both banks of one read
  always_comb begin
    error_pair = '0;
    error_pair.beam = beam_i;
    error_pair.grain = grain_i;
    for (int unsigned buffer = 0; buffer < Buffers; buffer++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (ram_error_i[buffer][bank]) begin
          error_pair.valid[bank] = 1'b1;
          error_pair.uncorrectable[bank] = ram_uncorrectable_i[buffer][bank];
          error_pair.addr[bank] = ram_error_addr_i[buffer][bank];
        end
      end
    end
  end
  assign error_push = |error_pair.valid;

  nsp_fifo_sync #(
      .Width($bits(error_pair_t)),
      .Depth(ErrorDepth)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (error_push),
      .in_ready_o (error_room),
      .in_data_i  (error_pair),
      .out_valid_o(error_head_valid),
      .out_ready_i(error_pop),
      .out_data_o (error_head),
      .level_o    (error_level)
  );

  assign hold_o = 32'(error_level) + ErrorsInFlight >= ErrorDepth;

  // Send the high bank first, then the low bank
  assign error_left = error_head.valid & ~error_sent_q;
  assign error_bank = !error_left[0];
  assign error_valid_o = error_head_valid;
  assign error_pop = error_valid_o && error_ready_i && error_left == (Banks'(1) << error_bank);

  always_comb begin
    error_o = '0;
    error_o.kind = error_head.uncorrectable[error_bank] ? ErrUncorrectable : ErrCorrectable;
    error_o.unit = UnitFar;
    error_o.beam = error_head.beam;
    error_o.grain = error_head.grain;
    error_o.detail = DetailW'(error_head.addr[error_bank]);
    error_o.detail[DetailW-1] = error_bank;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_sent_q <= '0;
    end else if (error_pop) begin
      error_sent_q <= '0;
    end else if (error_valid_o && error_ready_i) begin
      error_sent_q[error_bank] <= 1'b1;
    end
  end

  `NSP_ASSERT(ErrorHeld, error_valid_o && !error_ready_i |=> error_valid_o && $stable(error_o))
  `NSP_ASSERT(ErrorNeverLost, error_push |-> error_room)
  `NSP_ASSERT(OneBufferRead, !(|ram_error_i[0] && |ram_error_i[1]))

endmodule
