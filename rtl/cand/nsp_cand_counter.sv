// Per-beam event counter

`include "nsp_assert.svh"

module nsp_cand_counter
  import nsp_pkg::*;
  import nsp_cand_pkg::*;
#(
    parameter int unsigned UpdateDepth = 8,
    parameter int unsigned Reserve = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Clearing during initialization
    input logic             clear_i,
    input logic [BeamW-1:0] clear_beam_i,

    // Increments
    input  logic             update_valid_i,
    output logic             update_ready_o,
    output logic             update_room_o,
    input  logic [BeamW-1:0] update_beam_i,

    // Host read, data in the next cycle
    input  logic                read_i,
    input  logic [   BeamW-1:0] read_beam_i,
    output logic [CounterW-1:0] read_data_o
);

  localparam int unsigned FillW = $clog2(UpdateDepth + 1);

  logic pending_valid;
  logic [BeamW-1:0] pending_beam;
  logic [FillW-1:0] pending_level;
  logic step_read;
  logic ram_read;
  logic [BeamW-1:0] ram_read_beam;
  logic [CounterW-1:0] ram_read_data;
  logic ram_write;
  logic [BeamW-1:0] ram_write_beam;
  logic [CounterW-1:0] ram_write_data;

  logic s1_valid_q;
  logic [BeamW-1:0] s1_beam_q;
  logic s2_valid_q;
  logic [BeamW-1:0] s2_beam_q;
  logic [CounterW-1:0] s2_data_q;
  logic [CounterW-1:0] s2_base;
  logic [CounterW-1:0] s2_next;

  logic w1_valid_q;
  logic [BeamW-1:0] w1_beam_q;
  logic [CounterW-1:0] w1_data_q;
  logic w2_valid_q;
  logic [BeamW-1:0] w2_beam_q;
  logic [CounterW-1:0] w2_data_q;

  // Queue increments while the host read holds the RAM port
  nsp_fifo_sync #(
      .Width(BeamW),
      .Depth(UpdateDepth)
  ) u_pending (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(update_valid_i),
      .in_ready_o(update_ready_o),
      .in_data_i(update_beam_i),
      .out_valid_o(pending_valid),
      .out_ready_i(step_read),
      .out_data_o(pending_beam),
      .level_o(pending_level)
  );

  assign update_room_o = 32'(pending_level) + Reserve <= UpdateDepth;

  // Give the read port to the host first
  assign step_read = pending_valid && !read_i && !clear_i;
  assign ram_read = read_i || step_read;
  assign ram_read_beam = read_i ? read_beam_i : pending_beam;

  nsp_ram_1r1w #(
      .Width(CounterW),
      .Depth(MaxBeams)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(ram_write),
      .write_addr_i(ram_write_beam),
      .write_data_i(ram_write_data),
      .read_i(ram_read),
      .read_addr_i(ram_read_beam),
      .read_data_o(ram_read_data)
  );

  assign read_data_o = ram_read_data;

  // Register the old value, then add one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= step_read;
      s2_valid_q <= s1_valid_q;
      w1_valid_q <= s2_valid_q;
      w2_valid_q <= w1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_beam_q <= pending_beam;
    s2_beam_q <= s1_beam_q;
    s2_data_q <= ram_read_data;
    w1_beam_q <= s2_beam_q;
    w1_data_q <= s2_next;
    w2_beam_q <= w1_beam_q;
    w2_data_q <= w1_data_q;
  end

  // Forward the two writes the RAM read could not see
  always_comb begin
    s2_base = s2_data_q;
    if (w2_valid_q && (w2_beam_q == s2_beam_q)) begin
      s2_base = w2_data_q;
    end
    if (w1_valid_q && (w1_beam_q == s2_beam_q)) begin
      s2_base = w1_data_q;
    end
  end

  assign s2_next = s2_base + 1'b1;

  assign ram_write = clear_i || s2_valid_q;
  assign ram_write_beam = clear_i ? clear_beam_i : s2_beam_q;
  assign ram_write_data = clear_i ? '0 : s2_next;

  `NSP_ASSERT(NoUpdateDuringClear, clear_i |-> !s1_valid_q && !s2_valid_q)
  `NSP_ASSERT(UpdateNotLost, update_valid_i |-> update_ready_o)
  `NSP_ASSERT(ReserveLegal, Reserve < UpdateDepth)
  `NSP_ASSERT_KNOWN(ReadyKnown, update_ready_o)

endmodule
