// Memory beat decoder

// granule_error_o flags the granules with an uncorrectable error. The spare top byte of the beat
// carries no check bits and is ignored.
/* verilator lint_off UNUSEDSIGNAL */
module nsp_beat_decode
  import nsp_pkg::*;
(
    input  logic [    AxiDataW-1:0] beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [   BeatDataW-1:0] data_o,
    output logic                    corrected_o,
    output logic                    uncorrectable_o,
    output logic [BeatGranules-1:0] granule_error_o
);

  logic [BeatGranules-1:0] corrected;

  // Decode every data granule with its check byte
  for (genvar granule = 0; granule < BeatGranules; granule++) begin : gen_granule
    // Only the classification is reported per granule
    /* verilator lint_off PINCONNECTEMPTY */
    nsp_secded_72_64_dec u_dec (
        .code_i({beat_i[BeatDataW+granule*CheckW+:CheckW], beat_i[granule*GranuleW+:GranuleW]}),
        .data_o(data_o[granule*GranuleW+:GranuleW]),
        .syndrome_o(),
        .corrected_o(corrected[granule]),
        .uncorrectable_o(granule_error_o[granule])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign corrected_o = |corrected;
  assign uncorrectable_o = |granule_error_o;

endmodule
