// Cluster output queue

`include "nsp_assert.svh"

module nsp_cluster_queue #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [LevelW-1:0] level_o
);

  logic fifo_valid;
  logic push;
  logic pop;
  logic out_valid_q;

  nsp_fifo_sync #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_data_i(in_data_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(out_ready_i),
      .out_data_o(out_data_o),
      .level_o(level_o)
  );

  assign push = in_valid_i && in_ready_o;
  assign pop  = fifo_valid && out_ready_i;

  // Copy the output valid into a flop that drives only the port, because the FIFO's own valid
  // steers its storage. A flop FIFO holds its head at the output whenever it holds an entry, so
  // the copy is set exactly when the next level is not zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= push || (level_o > LevelW'(1)) || (level_o == LevelW'(1) && !pop);
    end
  end

  assign out_valid_o = out_valid_q;

  `NSP_ASSERT(ValidCopy, out_valid_q == fifo_valid)

endmodule
