set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach f [glob $libdir/*RVT_SS*.lib*] { read_liberty $f }
read_liberty $libdir/fakeram_256x64.lib
read_liberty $libdir/fakeregfile_128x64.lib
read_liberty $libdir/fakeregfile_64x64.lib
read_liberty $libdir/fakeregfile_32x46.lib
read_verilog $::env(EU_NETLIST)
link_design eu_top
read_sdc $::env(EU_ROOT)/syn/eu_top.sdc
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_delay max -digits 1 -fields {fanout}
report_checks -path_delay min -digits 1
report_tns
report_wns
