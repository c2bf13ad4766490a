// SECDED (72,64) encoder

module nsp_secded_72_64_enc
  import nsp_secded_pkg::*;
(
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  logic [CheckW-1:0] check;

  // Form each check bit over its data mask
  always_comb begin
    for (int unsigned index = 0; index < CheckW; index++) begin
      check[index] = ^(data_i & HsiaoRows[index]);
    end
  end

  assign code_o = {check, data_i};

endmodule
