include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# UNIT LAYOUT
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SDC_FILE = $(EU_ROOT)/syn/unit.sdc
export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES =

# Unit tops keep their interface ports, which the netlist names csr.abort and so on.
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# Every port is timed from placement on. The floorplan repair sees rst_n
# still unbuffered on every flop of the unit, so it leaves rst_n out.
export PRE_FLOORPLAN_TCL = $(EU_ROOT)/syn/pnr_reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(EU_ROOT)/syn/pnr_reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(EU_ROOT)/syn/pnr_report.tcl

# Hold is repaired to 20 ps above zero before detailed route, because the
# extraction after it can take hold slack from paths into the register-file
# macros. With no margin eu_loop was clean after global route and 7.4 ps short
# at BC after detailed route.
export HOLD_SLACK_MARGIN = 20
