// Raw error log queue

`include "nsp_assert.svh"

module nsp_ctrl_log
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
#(
    parameter int unsigned NumRams = 1,
    localparam int unsigned QueueLevelW = $clog2(LogDepth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [GrainW-1:0] grain_i,

    // Unit error events
    input  logic         error_valid_i,
    output logic         error_ready_o,
    input  error_event_t error_i,

    // Errors of the control unit's own RAMs
    input logic [NumRams-1:0]              ram_error_valid_i,
    input logic [NumRams-1:0]              ram_error_uncorrectable_i,
    input logic [NumRams-1:0][DetailW-1:0] ram_error_detail_i,

    // Host side
    output logic                           head_valid_o,
    output error_event_t                   head_o,
    output logic         [QueueLevelW-1:0] level_o,
    input  logic                           pop_i,
    output logic         [           31:0] overflow_count_o,
    input  logic                           overflow_clear_i,
    output logic                           overflow_o
);

  localparam int unsigned DropW = $clog2(NumRams + 2);

  logic [NumRams-1:0] held_q;
  logic [NumRams-1:0] held_uncorrectable_q;
  logic [NumRams-1:0][DetailW-1:0] held_detail_q;
  logic [NumRams-1:0][GrainW-1:0] held_grain_q;
  logic [NumRams-1:0] drain;
  logic [NumRams-1:0] ram_drop;
  logic any_held;
  logic push_valid;
  error_event_t push_event;
  logic fifo_ready;
  logic fifo_drop;
  logic [DropW-1:0] drops;
  logic [31:0] overflow_q;

  // Pick the lowest held RAM event
  assign any_held = |held_q;

  always_comb begin
    drain = '0;
    push_event = error_i;
    for (int i = NumRams - 1; i >= 0; i--) begin
      if (held_q[i]) begin
        drain = '0;
        drain[i] = 1'b1;
        push_event = '{
            kind: held_uncorrectable_q[i] ? ErrUncorrectable : ErrCorrectable,
            unit: UnitCtrl,
            beam: '0,
            grain: held_grain_q[i],
            detail: held_detail_q[i]
        };
      end
    end
  end

  // Hold one event per RAM until the queue takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_uncorrectable_q <= '0;
      held_detail_q <= '0;
      held_grain_q <= '0;
    end else begin
      for (int i = 0; i < NumRams; i++) begin
        if (ram_error_valid_i[i] && (!held_q[i] || drain[i])) begin
          held_q[i] <= 1'b1;
          held_uncorrectable_q[i] <= ram_error_uncorrectable_i[i];
          held_detail_q[i] <= ram_error_detail_i[i];
          held_grain_q[i] <= grain_i;
        end else if (drain[i]) begin
          held_q[i] <= 1'b0;
        end
      end
    end
  end

  assign ram_drop = ram_error_valid_i & held_q & ~drain;

  // Queue events, dropping and counting what a full queue cannot take
  assign error_ready_o = !any_held;
  assign push_valid = any_held || error_valid_i;
  assign fifo_drop = push_valid && !fifo_ready;

  nsp_fifo_sync #(
      .Width($bits(error_event_t)),
      .Depth(LogDepth)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(push_valid),
      .in_ready_o(fifo_ready),
      .in_data_i(push_event),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .out_data_o(head_o),
      .level_o(level_o)
  );

  // Count lost events
  always_comb begin
    drops = DropW'(fifo_drop);
    for (int i = 0; i < NumRams; i++) begin
      drops = drops + DropW'(ram_drop[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if (overflow_clear_i) begin
      overflow_q <= 32'(drops);
    end else if (drops != '0) begin
      overflow_q <= (overflow_q > ~32'(drops)) ? '1 : overflow_q + 32'(drops);
    end
  end

  assign overflow_count_o = overflow_q;
  assign overflow_o = drops != '0;

  // Queue checks
  `NSP_ASSERT(PopOnlyWhenValid, pop_i |-> head_valid_o)
  `NSP_ASSERT(HeldDrainsFirst, any_held |-> !error_ready_o)
  `NSP_ASSERT(OneDrainAtATime, $onehot0(drain))
  `NSP_ASSERT(ErrorHeldUntilReady, error_valid_i && !error_ready_o |=> error_valid_i && $stable
                                   (error_i))

endmodule
