// Memory beat layout probe

module nsp_beat_pkg_probe
  import nsp_beat_pkg::*;
(
    input  level0_samples_t level0_samples_i,
    input  level0_counts_t  level0_counts_i,
    input  beat_data_t      beat_i,
    output beat_data_t      level0_beat_o,
    output level0_samples_t level0_samples_o,
    output level0_counts_t  level0_counts_o
);

  assign level0_beat_o = pack_level0(level0_samples_i, level0_counts_i);
  assign level0_samples_o = unpack_level0_samples(beat_i);
  assign level0_counts_o = unpack_level0_counts(beat_i);

endmodule
