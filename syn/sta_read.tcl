set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach f [glob $libdir/*RVT_SS*.lib*] { read_liberty $f }
foreach macro {fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46} {
  read_liberty $libdir/$macro.lib
}
read_verilog $::env(EU_NETLIST)
