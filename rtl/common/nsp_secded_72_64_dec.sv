// SECDED (72,64) decoder

module nsp_secded_72_64_dec
  import nsp_secded_pkg::*;
(
    input  logic [ CodeW-1:0] code_i,
    output logic [ DataW-1:0] data_o,
    output logic [CheckW-1:0] syndrome_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  logic [DataW-1:0] data;
  logic [CheckW-1:0] check;
  logic [DataW-1:0] flip;
  logic syndrome_odd;

  assign data  = code_i[DataW-1:0];
  assign check = code_i[CodeW-1:DataW];

  // Compute the syndrome
  always_comb begin
    for (int unsigned index = 0; index < CheckW; index++) begin
      syndrome_o[index] = (^(data & HsiaoRows[index])) ^ check[index];
    end
  end

  // Match the syndrome against every data column
  always_comb begin
    for (int unsigned index = 0; index < DataW; index++) begin
      flip[index] = (syndrome_o == HsiaoColumns[index]);
    end
  end

  // Classify the error
  assign syndrome_odd = ^syndrome_o;
  assign data_o = data ^ flip;
  assign corrected_o = syndrome_odd && ((|flip) || ((syndrome_o & (syndrome_o - 1'b1)) == '0));
  assign uncorrectable_o = (|syndrome_o) && !corrected_o;

endmodule
