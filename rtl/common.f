rtl/common/nsp_secded_pkg.sv
rtl/common/nsp_beat_pkg.sv
rtl/common/nsp_fifo_sync.sv
rtl/common/nsp_skid_buffer.sv
rtl/common/nsp_secded_72_64_enc.sv
rtl/common/nsp_secded_72_64_dec.sv
rtl/common/nsp_beat_encode.sv
rtl/common/nsp_beat_decode.sv
rtl/common/nsp_ram_pkg.sv
rtl/common/nsp_ram_1rw.sv
rtl/common/nsp_ram_1r1w.sv
rtl/common/nsp_init_walk.sv
rtl/common/nsp_ecc_ram.sv
rtl/common/nsp_scrub_walk.sv
rtl/common/nsp_reset_sync.sv
rtl/common/nsp_rr_arbiter.sv
rtl/common/nsp_wrr_arbiter.sv
rtl/common/nsp_crc32.sv
rtl/common/nsp_lzc.sv
rtl/common/nsp_recip.sv
rtl/common/nsp_rsqrt.sv
