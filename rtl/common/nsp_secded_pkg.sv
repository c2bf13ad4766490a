// SECDED (72,64) code tables

package nsp_secded_pkg;

  localparam int unsigned DataW = 64;
  localparam int unsigned CheckW = 8;
  // Each user of the package takes some of these constants
  /* verilator lint_off UNUSEDPARAM */
  // verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-package-parameter"
  // verilog_format: on
  localparam int unsigned CodeW = DataW + CheckW;

  typedef logic [DataW-1:0][CheckW-1:0] columns_t;
  typedef logic [CheckW-1:0][DataW-1:0] rows_t;

  // Hsiao code. Data bits 0..55 take the 56 weight-3 columns in increasing order and data bits
  // 56..63 the eight rotations of 8'h1F, so every check bit covers exactly 26 data bits.
  function automatic columns_t hsiao_columns();
    columns_t columns;
    int unsigned next;
    logic [CheckW-1:0] rotated;
    next = 0;
    for (int unsigned value = 0; value < 256; value++) begin
      if ($countones(value[CheckW-1:0]) == 3) begin
        columns[next] = value[CheckW-1:0];
        next++;
      end
    end
    rotated = 8'h1F;
    for (int unsigned bit_index = 0; bit_index < CheckW; bit_index++) begin
      columns[56+bit_index] = rotated;
      rotated = {rotated[CheckW-2:0], rotated[CheckW-1]};
    end
    return columns;
  endfunction

  // Transpose to one data mask per check bit
  function automatic rows_t hsiao_rows();
    columns_t columns;
    rows_t rows;
    columns = hsiao_columns();
    for (int unsigned check = 0; check < CheckW; check++) begin
      for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
        rows[check][bit_index] = columns[bit_index][check];
      end
    end
    return rows;
  endfunction

  localparam columns_t HsiaoColumns = hsiao_columns();
  localparam rows_t HsiaoRows = hsiao_rows();
  // verilog_format: off
`pragma diagnostic pop
  // verilog_format: on
  /* verilator lint_on UNUSEDPARAM */

endpackage
