rtl/boxcar/nsp_boxcar_pkg.sv
rtl/boxcar/nsp_boxcar_read.sv
rtl/boxcar/nsp_boxcar_gather.sv
rtl/boxcar/nsp_boxcar_gain.sv
rtl/boxcar/nsp_boxcar_snr.sv
rtl/boxcar/nsp_boxcar_noise.sv
rtl/boxcar/nsp_boxcar_core.sv
rtl/boxcar/nsp_boxcar_write.sv
rtl/boxcar/nsp_boxcar_record.sv
rtl/boxcar/nsp_boxcar_counter.sv
rtl/boxcar/nsp_boxcar.sv
