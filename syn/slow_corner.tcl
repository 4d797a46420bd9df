set platform $::env(FLOW_HOME)/platforms/asap7
set macros {fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64}

foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}
