# ASAP7 slow-corner libraries, standard cells and the memory macros
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeregfile_128x64.lib fakeram7_256x32.lib
} {
  read_liberty $platform/lib/NLDM/$lib
}
