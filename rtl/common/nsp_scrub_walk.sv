// Patrol scrub walk of one RAM group

`include "nsp_assert.svh"

module nsp_scrub_walk
  import nsp_pkg::*;
#(
    parameter  int unsigned                     NumRams = 1,
    parameter  int unsigned                     Depth   = 2,
    parameter  logic        [NumRams-1:0][31:0] Depths  = {NumRams{32'(Depth)}},
    parameter  int unsigned                     Spacing = 0,
    localparam int unsigned                     AddrW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Scrub bus
    input  logic          req_i,
    output scrub_answer_t answer_o,

    // Scrub ports of the group's RAMs
    output logic [NumRams-1:0] ram_req_o,
    output logic [  AddrW-1:0] ram_addr_o,
    input  logic [NumRams-1:0] ram_gnt_i
);

  localparam int unsigned RamW = (NumRams > 1) ? $clog2(NumRams) : 1;
  localparam int unsigned SpacingW = $clog2(Spacing + 1) > 0 ? $clog2(Spacing + 1) : 1;

  logic [RamW-1:0] ram_q;
  logic [AddrW-1:0] addr_q;
  logic last_word;
  logic last_ram;
  logic gnt;
  logic request;
  logic [AddrW-1:0] last_addr;

  // Hold requests back for Spacing cycles after each grant, so a group keeps at most one scrub
  // read in flight when Spacing covers its read latency
  if (Spacing > 0) begin : gen_spacing
    logic [SpacingW-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (request && gnt) begin
        wait_q <= SpacingW'(Spacing);
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
    end

    assign request = req_i && (wait_q == '0);
  end else begin : gen_no_spacing
    assign request = req_i;
  end

  // Find the last word of the current RAM
  always_comb begin
    last_addr = '0;
    for (int unsigned ram = 0; ram < NumRams; ram++) begin
      if (ram_q == RamW'(ram)) begin
        last_addr = AddrW'(Depths[ram] - 1);
      end
    end
  end

  assign gnt = ram_gnt_i[ram_q];
  assign last_word = addr_q == last_addr;
  assign last_ram = ram_q == RamW'(NumRams - 1);

  // Walk every word of every RAM, one word per grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_q  <= '0;
      addr_q <= '0;
    end else if (request && gnt) begin
      addr_q <= last_word ? '0 : addr_q + 1'b1;
      if (last_word) begin
        ram_q <= last_ram ? '0 : ram_q + 1'b1;
      end
    end
  end

  always_comb begin
    ram_req_o = '0;
    ram_req_o[ram_q] = request;
  end

  assign ram_addr_o = addr_q;
  assign answer_o   = '{gnt: request && gnt, wrapped: request && gnt && last_word && last_ram};

  // Check the walk and the depths
  for (genvar ram = 0; ram < NumRams; ram++) begin : gen_depth_check
    if (Depths[ram] < 1 || Depths[ram] > Depth) begin : gen_fail
      $fatal(1, "every depth must lie between 1 and Depth");
    end
  end

  `NSP_ASSERT(RamInRange, 32'(ram_q) < NumRams)
  `NSP_ASSERT(GrantOnlyRequested, (ram_gnt_i & ~ram_req_o) == '0)

endmodule
