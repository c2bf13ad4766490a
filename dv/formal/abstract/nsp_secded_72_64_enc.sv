// SECDED encoder abstraction

// Proofs that hold no corrupted word use this in place of the encoder. It keeps the data and
// leaves the check bits zero, which the matching decoder ignores.
module nsp_secded_72_64_enc
  import nsp_secded_pkg::*;
(
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  assign code_o = {{CheckW{1'b0}}, data_i};

endmodule
