# Slow-corner Liberty files

# Read the RVT cells at SS, 0.63 V and 100 C, and the macros, without the platform's known warning
if {[info commands suppress_message] ne ""} {
  suppress_message STA 1212
} else {
  suppress_msg 1212
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [list \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  fakeram7_2048x39.lib fakeram7_256x256.lib fakeram7_64x256.lib fakeram7_256x32.lib \
  fakeram7_128x64.lib fakeregfile_128x64.lib fakeregfile_64x64.lib fakeregfile_32x46.lib] {
  read_liberty $lib_dir/$lib
}
