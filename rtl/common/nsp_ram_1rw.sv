// Single-port RAM wrapper

`include "nsp_assert.svh"

// Read data appear on rdata_o one cycle after the request and hold until the next read. rdata_o is
// undefined after a write. Arrays up to 4,096 bits are flops. Larger arrays are tiled onto the
// ASAP7 fakeram7 macro whose tiling takes the least area. A write with broadcast_i set reaches the
// same word of every macro row, so a walk of addresses 0 to row_last_o fills the whole array.
module nsp_ram_1rw
  import nsp_ram_pkg::*;
#(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             broadcast_i,
    output logic [AddrW-1:0] row_last_o,
    output logic [Width-1:0] rdata_o
);

  localparam bit UseMacro = (Width * Depth) > FlopLimit;

  if (!UseMacro) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !write_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
    assign row_last_o = AddrW'(Depth - 1);

    // A flop array is written one word at a time, so broadcast has nothing to reach
    logic unused_broadcast;
    assign unused_broadcast = broadcast_i;
  end else begin : gen_macro
    localparam macro_e Kind = pick_macro(Width, Depth, 1'b0);
    localparam int unsigned MacroDepth = int'(Macros[Kind].depth);
    localparam int unsigned MacroWidth = int'(Macros[Kind].width);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedW = Columns * MacroWidth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] read_row_q;
    logic [PaddedW-1:0] wdata_padded;
    logic [Rows-1:0][PaddedW-1:0] row_rdata;
    // Padding columns above Width are never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into macro row and word
    if (AddrW > MacroAddrW) begin : gen_row_split
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = RowW'(addr_i[AddrW-1:MacroAddrW]);
    end else begin : gen_single_row
      always_comb begin
        macro_addr = '0;
        macro_addr[AddrW-1:0] = addr_i;
      end

      assign row = '0;
    end

    always_comb begin
      wdata_padded = '0;
      wdata_padded[Width-1:0] = wdata_i;
    end

    assign row_last_o = AddrW'(((Depth < MacroDepth) ? Depth : MacroDepth) - 1);

    // Remember which row answers the read
    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) begin
        read_row_q <= row;
      end
    end

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      localparam logic [RowW-1:0] RowIndex = row_index;

      logic enable;

      assign enable = req_i && ((write_i && broadcast_i) || (row == RowIndex));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [MacroWidth-1:0] macro_rdata;

        if (Kind == MacroRam2048x39) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .rd_out(macro_rdata),
              .addr_in(macro_addr),
              .we_in(write_i),
              .wd_in(wdata_padded[column*MacroWidth+:MacroWidth]),
              .clk(clk_i),
              .ce_in(enable)
          );
        end else if (Kind == MacroRam256x256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .rd_out(macro_rdata),
              .addr_in(macro_addr),
              .we_in(write_i),
              .wd_in(wdata_padded[column*MacroWidth+:MacroWidth]),
              .clk(clk_i),
              .ce_in(enable)
          );
        end else if (Kind == MacroRam64x256) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .rd_out(macro_rdata),
              .addr_in(macro_addr),
              .we_in(write_i),
              .wd_in(wdata_padded[column*MacroWidth+:MacroWidth]),
              .clk(clk_i),
              .ce_in(enable)
          );
        end else if (Kind == MacroRam256x32) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .rd_out(macro_rdata),
              .addr_in(macro_addr),
              .we_in(write_i),
              .wd_in(wdata_padded[column*MacroWidth+:MacroWidth]),
              .clk(clk_i),
              .ce_in(enable)
          );
        end else begin : gen_128x64
          fakeram7_128x64 u_macro (
              .rd_out(macro_rdata),
              .addr_in(macro_addr),
              .we_in(write_i),
              .wd_in(wdata_padded[column*MacroWidth+:MacroWidth]),
              .clk(clk_i),
              .ce_in(enable)
          );
        end

        assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = macro_rdata;
      end
    end

    assign rdata_padded = row_rdata[read_row_q];
    assign rdata_o = rdata_padded[Width-1:0];
  end

  `NSP_ASSERT(AddressInRange, req_i |-> 32'(addr_i) < Depth, clk_i, rst_ni)
  `NSP_ASSERT_KNOWN(RequestKnown, req_i, clk_i, rst_ni)

endmodule
