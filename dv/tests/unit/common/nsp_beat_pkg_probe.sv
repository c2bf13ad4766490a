// Memory beat layout probe

module nsp_beat_pkg_probe
  import nsp_beat_pkg::*;
(
    input  level0_samples_t level0_samples_i,
    input  level0_counts_t  level0_counts_i,
    input  level1_samples_t level1_samples_i,
    input  level2_samples_t level2_samples_i,
    input  counts_t         counts_i,
    input  beat_data_t      beat_i,
    output beat_data_t      level0_beat_o,
    output beat_data_t      level1_beat_o,
    output beat_data_t      level2_beat_o,
    output beat_data_t      count_beat_o,
    output level0_samples_t level0_samples_o,
    output level0_counts_t  level0_counts_o,
    output level1_samples_t level1_samples_o,
    output level2_samples_t level2_samples_o,
    output counts_t         counts_o
);

  assign level0_beat_o = pack_level0(level0_samples_i, level0_counts_i);
  assign level1_beat_o = pack_level1(level1_samples_i);
  assign level2_beat_o = pack_level2(level2_samples_i);
  assign count_beat_o = pack_counts(counts_i);
  assign level0_samples_o = unpack_level0_samples(beat_i);
  assign level0_counts_o = unpack_level0_counts(beat_i);
  assign level1_samples_o = unpack_level1_samples(beat_i);
  assign level2_samples_o = unpack_level2_samples(beat_i);
  assign counts_o = unpack_counts(beat_i);

endmodule
