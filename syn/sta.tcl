source [file join [file dirname [info script]] sta_read.tcl]
link_design eu_top
read_sdc $::env(EU_ROOT)/syn/eu_top.sdc
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_delay max -digits 1 -fields {fanout}
report_checks -path_delay min -digits 1
report_tns
report_wns
report_tns -min
report_wns -min
