// Memory beat encoder

module nsp_beat_encode
  import nsp_pkg::*;
(
    input  logic [BeatDataW-1:0] data_i,
    output logic [ AxiDataW-1:0] beat_o
);

  localparam int unsigned SpareW = AxiDataW - BeatDataW - BeatGranules * CheckW;

  logic [BeatGranules-1:0][CheckW-1:0] check;

  // Encode every data granule
  for (genvar granule = 0; granule < BeatGranules; granule++) begin : gen_granule
    // The data half of the code repeats data_i
    /* verilator lint_off UNUSEDSIGNAL */
    logic [GranuleW+CheckW-1:0] code;
    /* verilator lint_on UNUSEDSIGNAL */

    nsp_secded_72_64_enc u_enc (
        .data_i(data_i[granule*GranuleW+:GranuleW]),
        .code_o(code)
    );

    assign check[granule] = code[GranuleW+:CheckW];
  end

  // Place check byte k at bit 448 + 8k and zero the last byte
  assign beat_o = {{SpareW{1'b0}}, check, data_i};

endmodule
