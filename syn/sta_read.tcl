# The lists match the flow's WC and BC corners of the platform.
set corner [expr {[info exists ::env(EU_CORNER)] ? $::env(EU_CORNER) : "WC"}]
set process [dict get {WC SS BC FF} $corner]
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [list AO_RVT_${process}_nldm_211120.lib.gz INVBUF_RVT_${process}_nldm_220122.lib.gz \
    OA_RVT_${process}_nldm_211120.lib.gz SIMPLE_RVT_${process}_nldm_211120.lib.gz \
    SEQ_RVT_${process}_nldm_220123.lib] {
  read_liberty $libdir/asap7sc7p5t_$lib
}
foreach macro {fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46} {
  read_liberty $libdir/$macro.lib
}
read_verilog $::env(EU_NETLIST)
