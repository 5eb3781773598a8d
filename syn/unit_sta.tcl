source [file join [file dirname [info script]] sta_read.tcl]
link_design $::env(EU_TOP)
read_sdc $::env(EU_ROOT)/syn/eu_top.sdc

# ALL PATHS
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_delay max -digits 1 -fields {fanout}

# PATHS BETWEEN REGISTERS AND MACROS
# The flat ports of the wrapper carry the budget of eu_top.sdc, so the paths
# inside the unit are listed on their own.
set internal_from [all_registers -clock_pins]
set internal_to [all_registers -data_pins]
report_checks -path_delay max -from $internal_from -to $internal_to -group_path_count 10 \
  -format end -digits 1
report_checks -path_delay max -from $internal_from -to $internal_to -digits 1 -fields {fanout}

# REGISTER FILE INPUTS
set macro_inputs [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fakeregfile*" *] \
  -filter "direction == input"]
report_checks -path_delay max -to $macro_inputs -group_path_count 10 -format end -digits 1
report_checks -path_delay max -to $macro_inputs -digits 1 -fields {fanout}

report_checks -path_delay min -digits 1
report_tns
report_wns
