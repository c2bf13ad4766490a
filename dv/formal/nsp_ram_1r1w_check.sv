// RAM read-after-write checker

`include "nsp_check.svh"

// Keep the last word written to one address, chosen freely, and check that a read returns it
module nsp_ram_1r1w_check #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrW = 6
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             write_i,
    input logic [AddrW-1:0] write_addr_i,
    input logic [Width-1:0] write_data_i,
    input logic             read_i,
    input logic [AddrW-1:0] read_addr_i,
    input logic [Width-1:0] read_data_o
);

  `NSP_CHECK_START
  `NSP_CHECK_CONSTANT(watched_addr, AddrW)
  `NSP_CHECK_ASSUME(WatchedInRange, 1'b1, 32'(watched_addr) < Depth)

  logic written_q;
  logic [Width-1:0] last_q;
  logic read_q;
  logic [Width-1:0] expected_q;

  // Remember the watched word once written, and what a read of it must return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      last_q <= '0;
      read_q <= 1'b0;
      expected_q <= '0;
    end else begin
      if (write_i && write_addr_i == watched_addr) begin
        written_q <= 1'b1;
        last_q <= write_data_i;
      end
      read_q <= read_i && read_addr_i == watched_addr && written_q;
      if (read_i) begin
        expected_q <= last_q;
      end
    end
  end

  // A read returns the word written before it, and old data when both meet in one cycle
  `NSP_CHECK(ReadReturnsLastWrite, read_q, read_data_o == expected_q)

endmodule

bind nsp_ram_1r1w nsp_ram_1r1w_check #(
    .Width(Width),
    .Depth(Depth),
    .AddrW(AddrW)
) u_ram_1r1w_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(write_i),
    .write_addr_i(write_addr_i),
    .write_data_i(write_data_i),
    .read_i(read_i),
    .read_addr_i(read_addr_i),
    .read_data_o(read_data_o)
);
