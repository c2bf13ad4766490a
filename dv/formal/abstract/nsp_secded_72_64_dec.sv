// SECDED decoder abstraction

// Proofs that hold no corrupted word use this in place of the decoder. The codec proof shows that
// the real decoder returns every encoded word unchanged and flags nothing, which is all this
// abstraction does.
module nsp_secded_72_64_dec
  import nsp_secded_pkg::*;
(
    input  logic [ CodeW-1:0] code_i,
    output logic [ DataW-1:0] data_o,
    output logic [CheckW-1:0] syndrome_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  // The check bits carry nothing here
  // verilator lint_off UNUSEDSIGNAL
  logic [CheckW-1:0] unused_check;
  assign unused_check = code_i[CodeW-1:DataW];
  // verilator lint_on UNUSEDSIGNAL

  assign data_o = code_i[DataW-1:0];
  assign syndrome_o = '0;
  assign corrected_o = 1'b0;
  assign uncorrectable_o = 1'b0;

endmodule
