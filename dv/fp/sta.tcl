source [file join [file dirname [info script]] ../../syn/sta_read.tcl]
link_design eu_fp_tb

# The flat-port wrapper has no registers on its ports, so only paths between
# registers of the engine are timed.
create_clock -name core_clock -period 4006 [get_ports clk]
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_delay max -digits 1 -fields {fanout}
report_checks -path_delay min -digits 1
report_tns
report_wns
