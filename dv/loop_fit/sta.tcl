source [file join $::env(EU_ROOT) syn sta_read.tcl]
link_design eu_loop_fit
create_clock -name core_clock -period 4006 [get_ports clk]
report_checks -path_delay max -group_path_count 5 -format end -digits 1
report_checks -path_delay max -digits 1
report_wns
report_tns
