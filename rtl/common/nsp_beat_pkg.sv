// Memory beat layouts

package nsp_beat_pkg;

  import nsp_pkg::*;

  localparam int unsigned Level0Rows = 3;
  localparam int unsigned TailBase = BeatWords * RowSampleW;

  typedef logic [BeatDataW-1:0] beat_data_t;
  typedef logic [TailBase-1:0] sample_field_t;
  typedef logic [Level0Rows*CountW-1:0] tail_field_t;
  typedef logic [Level0Rows-1:0][GrainSamples-1:0][RowSampleW-1:0] level0_samples_t;
  typedef logic [Level0Rows-1:0][CountW-1:0] level0_counts_t;

  // Unpack functions take the whole beat and read only their fields. Each client calls only the
  // functions of its own beats.
  /* verilator lint_off UNUSEDSIGNAL */
  // verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-package-subroutine"
  // verilog_format: on

  // Pack a level-0 sample beat: row r word k at bit 16 (8r + k), count r at bit 384 + 18r
  function automatic beat_data_t pack_level0(level0_samples_t samples, level0_counts_t counts);
    beat_data_t beat;
    beat = '0;
    beat[TailBase-1:0] = sample_field_t'(samples);
    beat[TailBase+:Level0Rows*CountW] = tail_field_t'(counts);
    return beat;
  endfunction

  function automatic level0_samples_t unpack_level0_samples(beat_data_t beat);
    return level0_samples_t'(beat[TailBase-1:0]);
  endfunction

  function automatic level0_counts_t unpack_level0_counts(beat_data_t beat);
    return level0_counts_t'(beat[TailBase+:Level0Rows*CountW]);
  endfunction

  // verilog_format: off
`pragma diagnostic pop
  // verilog_format: on
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
