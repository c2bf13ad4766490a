// Patrol scrub walk of one RAM group

`include "nsp_assert.svh"

module nsp_scrub_walk
  import nsp_pkg::*;
#(
    parameter  int unsigned NumRams = 1,
    parameter  int unsigned Depth   = 2,
    localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1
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

  logic [RamW-1:0] ram_q;
  logic [AddrW-1:0] addr_q;
  logic last_word;
  logic last_ram;
  logic gnt;

  assign gnt = ram_gnt_i[ram_q];
  assign last_word = addr_q == AddrW'(Depth - 1);
  assign last_ram = ram_q == RamW'(NumRams - 1);

  // Walk every word of every RAM, one word per grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_q  <= '0;
      addr_q <= '0;
    end else if (req_i && gnt) begin
      addr_q <= last_word ? '0 : addr_q + 1'b1;
      if (last_word) begin
        ram_q <= last_ram ? '0 : ram_q + 1'b1;
      end
    end
  end

  always_comb begin
    ram_req_o = '0;
    ram_req_o[ram_q] = req_i;
  end

  assign ram_addr_o = addr_q;
  assign answer_o   = '{gnt: req_i && gnt, wrapped: req_i && gnt && last_word && last_ram};

  `NSP_ASSERT(RamInRange, 32'(ram_q) < NumRams)
  `NSP_ASSERT(GrantOnlyRequested, (ram_gnt_i & ~ram_req_o) == '0)

endmodule
