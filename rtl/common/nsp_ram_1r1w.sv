// Two-port RAM wrapper

`include "nsp_assert.svh"

// Read data appear on read_data_o one cycle after read_i and hold until the next read. A read of
// the word written in the same cycle returns the old data. Arrays up to 4,096 bits are flops.
// Larger arrays are tiled onto the ASAP7 fakeregfile macro whose tiling takes the least area.
module nsp_ram_1r1w
  import nsp_ram_pkg::*;
#(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             write_i,
    input  logic [AddrW-1:0] write_addr_i,
    input  logic [Width-1:0] write_data_i,
    input  logic             read_i,
    input  logic [AddrW-1:0] read_addr_i,
    output logic [Width-1:0] read_data_o
);

  localparam bit UseMacro = (Width * Depth) > FlopLimit;

  if (!UseMacro) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] read_data_q;

    // Write one word
    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[write_addr_i] <= write_data_i;
      end
    end

    // Read one word, old data on a colliding write
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_q <= mem_q[read_addr_i];
      end
    end

    assign read_data_o = read_data_q;
  end else begin : gen_macro
    localparam macro_e Kind = pick_macro(Width, Depth, 1'b1);
    localparam int unsigned MacroDepth = int'(Macros[Kind].depth);
    localparam int unsigned MacroWidth = int'(Macros[Kind].width);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedW = Columns * MacroWidth;

    logic [MacroAddrW-1:0] macro_write_addr;
    logic [MacroAddrW-1:0] macro_read_addr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] read_row_q;
    logic [PaddedW-1:0] write_data_padded;
    logic [Rows-1:0][PaddedW-1:0] row_read_data;
    // Padding columns above Width are never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] read_data_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split addresses into macro row and word
    if (AddrW > MacroAddrW) begin : gen_row_split
      assign macro_write_addr = write_addr_i[MacroAddrW-1:0];
      assign macro_read_addr = read_addr_i[MacroAddrW-1:0];
      assign write_row = RowW'(write_addr_i[AddrW-1:MacroAddrW]);
      assign read_row = RowW'(read_addr_i[AddrW-1:MacroAddrW]);
    end else begin : gen_single_row
      always_comb begin
        macro_write_addr = '0;
        macro_read_addr = '0;
        macro_write_addr[AddrW-1:0] = write_addr_i;
        macro_read_addr[AddrW-1:0] = read_addr_i;
      end

      assign write_row = '0;
      assign read_row  = '0;
    end

    always_comb begin
      write_data_padded = '0;
      write_data_padded[Width-1:0] = write_data_i;
    end

    // Remember which row answers the read
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      localparam logic [RowW-1:0] RowIndex = row_index;

      logic write_enable;
      logic read_enable;

      assign write_enable = write_i && (write_row == RowIndex);
      assign read_enable  = read_i && (read_row == RowIndex);

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [MacroWidth-1:0] macro_rdata;

        if (Kind == MacroRegfile128x64) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(macro_rdata),
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(read_enable),
              .wen_in(write_enable),
              .raddr_in(macro_read_addr),
              .waddr_in(macro_write_addr),
              .wdata_in(write_data_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in('1)
          );
        end else if (Kind == MacroRegfile64x64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(macro_rdata),
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(read_enable),
              .wen_in(write_enable),
              .raddr_in(macro_read_addr),
              .waddr_in(macro_write_addr),
              .wdata_in(write_data_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in('1)
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(macro_rdata),
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(read_enable),
              .wen_in(write_enable),
              .raddr_in(macro_read_addr),
              .waddr_in(macro_write_addr),
              .wdata_in(write_data_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in('1)
          );
        end

        assign row_read_data[row_index][column*MacroWidth+:MacroWidth] = macro_rdata;
      end
    end

    assign read_data_padded = row_read_data[read_row_q];
    assign read_data_o = read_data_padded[Width-1:0];
  end

  `NSP_ASSERT(WriteAddressInRange, write_i |-> 32'(write_addr_i) < Depth, clk_i, rst_ni)
  `NSP_ASSERT(ReadAddressInRange, read_i |-> 32'(read_addr_i) < Depth, clk_i, rst_ni)
  `NSP_ASSERT_KNOWN(WriteKnown, write_i, clk_i, rst_ni)
  `NSP_ASSERT_KNOWN(ReadKnown, read_i, clk_i, rst_ni)

endmodule
