// SECDED codec checker

`include "nsp_check.svh"

// Encode a word chosen freely and check that the decoder returns it unflagged
module nsp_secded_check
  import nsp_secded_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  `NSP_CHECK_START
  `NSP_CHECK_CONSTANT(data, DataW)

  logic [CodeW-1:0] code;
  logic [DataW-1:0] decoded;
  logic [CheckW-1:0] syndrome;
  logic corrected;
  logic uncorrectable;

  nsp_secded_72_64_enc u_encode (
      .data_i(data),
      .code_o(code)
  );

  nsp_secded_72_64_dec u_decode (
      .code_i(code),
      .data_o(decoded),
      .syndrome_o(syndrome),
      .corrected_o(corrected),
      .uncorrectable_o(uncorrectable)
  );

  // An encoded word decodes to itself with a zero syndrome and no flag
  `NSP_CHECK(RoundTrip, 1'b1, decoded == data && syndrome == '0 && !corrected && !uncorrectable)

endmodule
